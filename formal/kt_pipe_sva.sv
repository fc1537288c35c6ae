// Concurrent forms of the update pipeline proofs, bound into the formal harness.
`include "kt_assert.svh"

module kt_pipe_sva
  import kt_pkg::*;
#(
  parameter  int unsigned Sets = 4,
  parameter  int unsigned Ways = 2,
  parameter  int unsigned VerW = 6,
  localparam int unsigned SetW = $clog2(Sets),
  localparam int unsigned WayW = $clog2(Ways)
) (
  input logic clk_i,
  input logic rst_ni,

  // Slot grid
  input logic [1:0] phase_i,
  input logic       init_done_i,
  input logic       slot_i,

  // Op issued this cycle and its outcome in the serial model
  input logic                      issue_i,
  input logic                      issue_pkt_i,
  input logic                      issue_scan_i,
  input logic                      issue_table_i,
  input logic                      issue_wr_i,
  input logic                      issue_exp_i,
  input logic       [KT_FWD_W-1:0] issue_fwd_i,
  input logic                      issue_prior_valid_i,
  input logic       [    VerW-1:0] issue_prior_ver_i,
  input logic       [KT_SEQ_W-1:0] issue_seq_i,
  input logic       [    SetW-1:0] issue_set_i,
  input logic       [    WayW-1:0] issue_way_i,
  input kt_entry_t                 issue_entry_i,
  input kt_export_t                issue_export_i,

  // Table ports and contents
  input logic                               op_write_i,
  input logic      [SetW-1:0]               wr_set_i,
  input logic      [Ways-1:0]               wr_ways_i,
  input kt_entry_t                          wr_entry_i,
  input logic                               rd_i,
  input logic      [Ways-1:0]               ram_req_i,
  input logic      [Ways-1:0]               ram_we_i,
  input kt_entry_t [Sets-1:0][    Ways-1:0] ram_i,
  input logic                               view_live_i,
  input logic      [Ways-1:0]               view_valid_i,
  input logic      [Ways-1:0][KT_TAG_W-1:0] view_tag_i,

  // Outputs of the pipeline and the ALU
  input kt_alu_op_t                 alu_op_i,
  input logic        [    VerW-1:0] alu_prior_i,
  input kt_tree_in_t                tree_i,
  input logic                       exp_push_i,
  input kt_export_t                 exp_i,
  input logic        [KT_OCC_W-1:0] occupancy_i,
  input logic        [KT_OCC_W-1:0] ram_valid_i,

  // Credits and requests
  input logic [$clog2(KT_VRD_DEPTH+1)-1:0] vrd_avail_i,
  input logic [$clog2(KT_EXP_DEPTH+1)-1:0] exp_avail_i,
  input logic                              vrd_sum_ok_i,
  input logic                              exp_sum_ok_i,
  input logic                              pkt_ready_i,
  input logic                              exp_free_i,
  input logic                              scan_req_i
);

  localparam int unsigned ScanWindow = KT_SLOT * KT_FORCE_SCAN;

  // ---------------------------------------------------------------------------
  // SETS WITH A FLOW IN TWO WAYS
  // ---------------------------------------------------------------------------
  logic ram_dup;
  logic view_dup;

  always_comb begin
    ram_dup  = 1'b0;
    view_dup = 1'b0;
    for (int a = 0; a < Ways; a++) begin
      for (int b = a + 1; b < Ways; b++) begin
        for (int s = 0; s < Sets; s++) begin
          if (ram_i[s][a].valid && ram_i[s][b].valid && ram_i[s][a].tag == ram_i[s][b].tag) begin
            ram_dup = 1'b1;
          end
        end
        if (view_valid_i[a] && view_valid_i[b] && view_tag_i[a] == view_tag_i[b]) begin
          view_dup = 1'b1;
        end
      end
    end
  end

  // Property declarations with local variables are laid out by hand.
  // verilog_format: off

  // ---------------------------------------------------------------------------
  // ORDERING
  // ---------------------------------------------------------------------------
  property p_writeback;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    kt_entry_t entry;
    (issue_i && issue_wr_i, set = issue_set_i, way = issue_way_i, entry = issue_entry_i)
      |-> ##KT_WB_CYCLE (op_write_i && wr_set_i == set && wr_ways_i == Ways'(1) << way
                         && wr_entry_i == entry);
  endproperty

  `KT_ASSERT(issue_slot, issue_i |-> phase_i == 2'd0 && init_done_i)
  `KT_ASSERT(writeback_due, p_writeback)
  `KT_ASSERT(writeback_only_due, op_write_i |-> $past(issue_i && issue_wr_i, KT_WB_CYCLE))
  `KT_ASSERT(writeback_phase, op_write_i |-> phase_i == 2'd1)
  `KT_ASSERT(writeback_one_per_slot, op_write_i |=> !op_write_i ##1 !op_write_i)
  `KT_ASSERT(no_write_on_read, rd_i |-> (ram_req_i & ram_we_i) == '0)

  // ---------------------------------------------------------------------------
  // EXCLUSIVE OWNERSHIP
  // ---------------------------------------------------------------------------
  `KT_ASSERT(ram_one_way, init_done_i |-> !ram_dup)
  `KT_ASSERT(view_one_way, view_live_i |-> !view_dup)

  // ---------------------------------------------------------------------------
  // FORWARDING
  // ---------------------------------------------------------------------------
  property p_fwd;
    logic [KT_FWD_W-1:0] fwd;
    (issue_i && issue_table_i, fwd = issue_fwd_i)
      |-> ##KT_ALU_START (alu_op_i.valid && alu_op_i.fwd == fwd);
  endproperty

  property p_prior;
    logic [VerW-1:0] ver;
    (issue_i && issue_table_i && issue_prior_valid_i, ver = issue_prior_ver_i)
      |-> ##(KT_ALU_START + KT_ALU_LAT) (alu_prior_i == ver);
  endproperty

  `KT_ASSERT(forward_source, p_fwd)
  `KT_ASSERT(forward_state, p_prior)
  `KT_ASSERT(alu_only_for_table_ops,
             alu_op_i.valid |-> $past(issue_i && issue_table_i, KT_ALU_START))

  // ---------------------------------------------------------------------------
  // NOTHING LOST OR DUPLICATED
  // ---------------------------------------------------------------------------
  property p_verdict;
    logic [KT_SEQ_W-1:0] seq;
    (issue_pkt_i, seq = issue_seq_i)
      |-> ##KT_WB_CYCLE (tree_i.valid && tree_i.vrd.seq == seq);
  endproperty

  property p_export;
    kt_export_t rec;
    (issue_i && issue_exp_i, rec = issue_export_i)
      |-> ##KT_WB_CYCLE (exp_push_i && exp_i == rec);
  endproperty

  `KT_ASSERT(verdict_per_packet, p_verdict)
  `KT_ASSERT(verdict_only_for_packet, tree_i.valid |-> $past(issue_pkt_i, KT_WB_CYCLE))
  `KT_ASSERT(export_per_displaced_entry, p_export)
  `KT_ASSERT(export_only_when_displaced,
             exp_push_i |-> $past(issue_i && issue_exp_i, KT_WB_CYCLE))
  `KT_ASSERT(occupancy_counts_ram, init_done_i |-> occupancy_i == ram_valid_i)
  `KT_ASSERT(verdict_credits_kept, vrd_sum_ok_i)
  `KT_ASSERT(export_credits_kept, exp_sum_ok_i)

  // ---------------------------------------------------------------------------
  // PROGRESS
  // ---------------------------------------------------------------------------
  // A ready head waits at most for the scanner's forced slot. A pending
  // scanner request is served within 64 slots, or the window ends early at a
  // slot with no export credit free (the proof counts such slots out instead).
  `KT_ASSERT(packet_issue_bound,
             slot_i && pkt_ready_i && !issue_pkt_i |-> ##KT_SLOT (issue_pkt_i || !pkt_ready_i))
  `KT_ASSERT(scan_issue_bound,
             slot_i && scan_req_i
             |-> ##[0:ScanWindow] (slot_i && (issue_scan_i || !scan_req_i || !exp_free_i)))
  `KT_ASSERT(credits_bounded,
             32'(vrd_avail_i) <= KT_VRD_DEPTH && 32'(exp_avail_i) <= KT_EXP_DEPTH)

  // verilog_format: on

endmodule

bind kt_pipe_formal kt_pipe_sva #(
    .Sets(Sets),
    .Ways(Ways),
    .VerW(VerW)
) u_sva (
  .clk_i              (clk_i),
  .rst_ni             (rst_ni),
  .phase_i            (phase_q),
  .init_done_i        (init_done),
  .slot_i             (slot),
  .issue_i            (issue),
  .issue_pkt_i        (meta_pop),
  .issue_scan_i       (scan_issue),
  .issue_table_i      (issue_rec.keyed),
  .issue_wr_i         (issue_rec.wr),
  .issue_exp_i        (issue_rec.exp),
  .issue_fwd_i        (issue_rec.fwd),
  .issue_prior_valid_i(issue_rec.old.valid),
  .issue_prior_ver_i  (issue_rec.old.ver),
  .issue_seq_i        (issue_rec.seq),
  .issue_set_i        (issue_rec.set),
  .issue_way_i        (issue_rec.way),
  .issue_entry_i      (issue_entry),
  .issue_export_i     (issue_export),
  .op_write_i         (op_write),
  .wr_set_i           (tbl_wr_set),
  .wr_ways_i          (tbl_wr_ways),
  .wr_entry_i         (tbl_wr_entry),
  .rd_i               (tbl_rd),
  .ram_req_i          (ram_req),
  .ram_we_i           (ram_we),
  .ram_i              (ram),
  .view_live_i        (view_live),
  .view_valid_i       (view_valid),
  .view_tag_i         (view_tag),
  .alu_op_i           (alu_op),
  .alu_prior_i        (alu_prior),
  .tree_i             (tree),
  .exp_push_i         (exp_push),
  .exp_i              (exp_rec),
  .occupancy_i        (occupancy),
  .ram_valid_i        (ram_valid),
  .vrd_avail_i        (vrd_avail),
  .exp_avail_i        (exp_avail),
  .vrd_sum_ok_i       (vrd_sum_ok),
  .exp_sum_ok_i       (exp_sum_ok),
  .pkt_ready_i        (pkt_ready),
  .exp_free_i         (exp_free != '0),
  .scan_req_i         (scan_req)
);
