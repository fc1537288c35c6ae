// Update pipeline testbench top with flat ports for the C++ harness.
`include "kt_assert.svh"

module kt_pipe_tb
  import kt_pkg::*;
#(
  parameter int unsigned Sets = KT_SETS,
  parameter int unsigned Ways = KT_WAYS
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [KT_TIME_W-1:0] now_i,
  input  logic [KT_TIME_W-1:0] age_timeout_i,
  input  logic [KT_TIME_W-1:0] age_interval_i,
  input  logic                 flush_i,
  output logic                 flush_busy_o,
  output logic                 init_done_o,

  // Metadata FIFO head
  input  logic                    meta_valid_i,
  input  logic [    KT_SEQ_W-1:0] meta_seq_i,
  input  logic [   KT_PORT_W-1:0] meta_port_i,
  input  logic                    meta_keyed_i,
  input  logic                    meta_no_l4_i,
  input  logic                    meta_parse_err_i,
  input  logic [    KT_SET_W-1:0] meta_set_i,
  input  logic [    KT_TAG_W-1:0] meta_tag_i,
  input  logic [  KT_PROTO_W-1:0] meta_proto_i,
  input  logic [ KT_L4PORT_W-1:0] meta_sport_i,
  input  logic [ KT_L4PORT_W-1:0] meta_dport_i,
  input  logic [ KT_SAMPLE_W-1:0] meta_len_i,
  input  logic [   KT_TIME_W-1:0] meta_arrival_i,
  input  logic [ KT_SAMPLE_W-1:0] meta_pay_word_i,
  input  logic [KT_WIN_CNT_W-1:0] meta_pay_bytes_i,
  input  logic [ KT_SAMPLE_W-1:0] meta_ent_thr_i,
  input  logic [   KT_WEXP_W-1:0] meta_wexp_i,
  input  logic                    meta_bank_i,
  input  logic                    meta_bank_valid_i,
  output logic                    meta_pop_o,

  // Credits
  input logic vrd_credit_i,
  input logic exp_credit_i,

  // Tree input
  output logic                         tree_valid_o,
  output logic                         tree_bank_o,
  output logic                         tree_bank_valid_o,
  output kt_feat_vec_t                 tree_feat_o,
  output logic         [KT_FLOW_W-1:0] tree_flow_o,
  output logic         [ KT_SEQ_W-1:0] tree_seq_o,
  output logic         [          7:0] tree_entropy_o,
  output logic         [          9:0] tree_flags_o,
  output logic                         tree_other_o,       // class, action or reserved bits set

  // Export
  output logic                 exp_push_o,
  output logic [          1:0] exp_reason_o,
  output logic [KT_FLOW_W-1:0] exp_flow_o,
  output logic [ KT_TAG_W-1:0] exp_tag_o,
  output logic [ KT_CNT_W-1:0] exp_count_o,
  output logic [KT_TIME_W-1:0] exp_last_o,
  output logic [KT_MEAN_W-1:0] exp_len_mean_o,
  output logic [         25:0] exp_len_var_o,
  output logic [KT_MEAN_W-1:0] exp_iat_mean_o,
  output logic [         25:0] exp_iat_var_o,
  output logic [KT_TIME_W-1:0] exp_op_time_o,
  output logic [ KT_SEQ_W-1:0] exp_next_seq_o,
  output logic                 exp_rsvd_o,

  // Status
  output logic [KT_OCC_W-1:0] occupancy_o,
  output logic                idle_o,
  output logic [         4:0] evt_o,        // flushed, aged, evicted, new_flow, hit

  // Probes into the pipeline
  output logic [         1:0] phase_o,
  output logic                scan_issue_o,
  output logic [         1:0] scan_kind_o,
  output logic [KT_SET_W-1:0] scan_set_o,
  output logic [KT_WAY_W-1:0] scan_way_o
);

  // ---------------------------------------------------------------------------
  // METADATA RECORD
  // ---------------------------------------------------------------------------
  kt_meta_t meta;

  always_comb begin
    meta            = '0;
    meta.seq        = meta_seq_i;
    meta.port       = meta_port_i;
    meta.keyed      = meta_keyed_i;
    meta.no_l4      = meta_no_l4_i;
    meta.parse_err  = meta_parse_err_i;
    meta.set        = meta_set_i;
    meta.tag        = meta_tag_i;
    meta.proto      = meta_proto_i;
    meta.sport      = meta_sport_i;
    meta.dport      = meta_dport_i;
    meta.len        = meta_len_i;
    meta.arrival    = meta_arrival_i;
    meta.payload    = {meta_pay_word_i, {(KT_WIN_W - KT_SAMPLE_W) {1'b0}}};
    meta.pay_bytes  = meta_pay_bytes_i;
    meta.ent_thr    = meta_ent_thr_i;
    meta.wexp       = meta_wexp_i;
    meta.bank       = meta_bank_i;
    meta.bank_valid = meta_bank_valid_i;
  end

  // ---------------------------------------------------------------------------
  // ENTROPY STAND-IN
  // ---------------------------------------------------------------------------
  // The payload's first word is the estimate, so the harness knows it.
  kt_ent_res_t ent_pipe_q[KT_ENT_LAT];
  kt_ent_res_t ent_req;

  always_comb begin
    ent_req         = '0;
    ent_req.valid   = meta_pop_o;
    ent_req.invalid = (meta.pay_bytes == '0);
    ent_req.value   = ent_req.invalid ? '1 : meta.payload[KT_WIN_W-1-:KT_SAMPLE_W];
    ent_req.low     = !ent_req.invalid && (ent_req.value < meta.ent_thr);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < KT_ENT_LAT; i++) begin
        ent_pipe_q[i] <= '0;
      end
    end else begin
      ent_pipe_q[0] <= ent_req;
      for (int i = 1; i < KT_ENT_LAT; i++) begin
        ent_pipe_q[i] <= ent_pipe_q[i-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DESIGN AND ALU STAND-IN
  // ---------------------------------------------------------------------------
  kt_alu_op_t  alu_op;
  kt_stats_t   alu_stats;
  kt_alu_res_t alu_res;
  kt_tree_in_t tree;
  kt_export_t  exp_rec;
  kt_evt_t     evt;

  kt_update_pipe #(
    .Sets(Sets),
    .Ways(Ways)
  ) u_pipe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .now_i         (now_i),
    .age_timeout_i (age_timeout_i),
    .age_interval_i(age_interval_i),
    .flush_i       (flush_i),
    .flush_busy_o  (flush_busy_o),
    .init_done_o   (init_done_o),
    .meta_valid_i  (meta_valid_i),
    .meta_i        (meta),
    .meta_pop_o    (meta_pop_o),
    .ent_res_i     (ent_pipe_q[KT_ENT_LAT-1]),
    .alu_op_o      (alu_op),
    .alu_stats_o   (alu_stats),
    .alu_res_i     (alu_res),
    .tree_o        (tree),
    .exp_push_o    (exp_push_o),
    .exp_o         (exp_rec),
    .vrd_credit_i  (vrd_credit_i),
    .exp_credit_i  (exp_credit_i),
    .occupancy_o   (occupancy_o),
    .idle_o        (idle_o),
    .evt_o         (evt)
  );

  kt_pipe_tb_alu u_alu (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .op_i   (alu_op),
    .stats_i(alu_stats),
    .res_o  (alu_res)
  );

  // ---------------------------------------------------------------------------
  // FLAT OUTPUTS
  // ---------------------------------------------------------------------------
  assign tree_valid_o = tree.valid;
  assign tree_bank_o = tree.bank;
  assign tree_bank_valid_o = tree.bank_valid;
  assign tree_feat_o = tree.feat;
  assign tree_flow_o = tree.vrd.flow;
  assign tree_seq_o = tree.vrd.seq;
  assign tree_entropy_o = tree.vrd.entropy;
  assign tree_flags_o = tree.vrd.flags;
  assign tree_other_o = (tree.vrd.cls != '0) || (tree.vrd.action != '0) || (tree.vrd.rsvd != '0);

  assign exp_reason_o = exp_rec.reason;
  assign exp_flow_o = exp_rec.flow;
  assign exp_tag_o = exp_rec.tag;
  assign exp_count_o = exp_rec.count;
  assign exp_last_o = exp_rec.last;
  assign exp_len_mean_o = exp_rec.stats.len_mean;
  assign exp_len_var_o = exp_rec.stats.len_var;
  assign exp_iat_mean_o = exp_rec.stats.iat_mean;
  assign exp_iat_var_o = exp_rec.stats.iat_var;
  assign exp_op_time_o = exp_rec.op_time;
  assign exp_next_seq_o = exp_rec.next_seq;
  assign exp_rsvd_o = exp_rec.rsvd != '0;

  assign evt_o = {evt.flushed, evt.aged, evt.evicted, evt.new_flow, evt.hit};

  assign phase_o = u_pipe.phase_q;
  assign scan_issue_o = u_pipe.scan_issue;
  assign scan_kind_o = u_pipe.scan_kind;
  assign scan_set_o = KT_SET_W'(u_pipe.scan_set);
  assign scan_way_o = KT_WAY_W'(u_pipe.scan_way);

  // Other units' events stay zero
  kt_evt_t evt_rest;

  always_comb begin
    evt_rest          = evt;
    evt_rest.hit      = 1'b0;
    evt_rest.new_flow = 1'b0;
    evt_rest.evicted  = 1'b0;
    evt_rest.aged     = 1'b0;
    evt_rest.flushed  = 1'b0;
  end

  `KT_ASSERT(evt_own_fields, evt_rest == '0)

endmodule
