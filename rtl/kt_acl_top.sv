// Kithairon-MAP prefix and range ACL on the port's packet stream.
`include "kt_assert.svh"

module kt_acl_top
  import kt_pkg::*;
  import kt_acl_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Packets in
  input  logic [KT_DATA_W-1:0] s_pkt_tdata_i,
  input  logic [KT_KEEP_W-1:0] s_pkt_tkeep_i,
  input  logic [KT_USER_W-1:0] s_pkt_tuser_i,
  input  logic                 s_pkt_tlast_i,
  input  logic                 s_pkt_tvalid_i,
  output logic                 s_pkt_tready_o,

  // Packet stream out
  output logic [KT_DATA_W-1:0] m_pkt_tdata_o,
  output logic [KT_KEEP_W-1:0] m_pkt_tkeep_o,
  output logic [KT_USER_W-1:0] m_pkt_tuser_o,
  output logic                 m_pkt_tlast_o,
  output logic                 m_pkt_tvalid_o,
  input  logic                 m_pkt_tready_i,

  // ACL verdicts
  output logic [KA_AVD_W-1:0] m_avd_tdata_o,
  output logic                m_avd_tvalid_o,
  input  logic                m_avd_tready_i,

  // APB4
  input  logic [KA_APB_ADDR_W-1:0] paddr_i,
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic [KT_APB_DATA_W-1:0] pwdata_i,
  input  logic [              3:0] pstrb_i,
  input  logic [              2:0] pprot_i,
  output logic [KT_APB_DATA_W-1:0] prdata_o,
  output logic                     pready_o,
  output logic                     pslverr_o
);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic rst_n;

  kt_rst_sync u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                                port_mode;
  logic                                key_valid;
  logic                                key_ready;
  kt_full_key_t                        key;
  kt_frame_kind_e                      kind;
  logic                                in_stall;

  logic                                node_wr_valid;
  logic           [    KA_LEVEL_W-1:0] node_wr_level;
  logic           [KA_NODE_ADDR_W-1:0] node_wr_index;
  ka_node_t                            node_wr_row;
  logic                                node_wr_done;
  logic                                rule_wr_valid;
  logic           [     KA_SLOT_W-1:0] rule_wr_slot;
  ka_rule_t                            rule_wr_row;
  logic                                rule_wr_done;
  ka_program_t                         shadow;
  logic                                commit_req;
  logic                                commit_done;
  logic                                old_live;
  logic                                programmed;
  logic           [      KA_GEN_W-1:0] generation;

  logic                                credit;
  logic                                reserve;
  logic                                force_slot;
  logic           [    KA_PHASE_W-1:0] phase;
  logic                                res_valid;
  ka_walk_res_t                        res;
  logic                                push;
  ka_avd_t                             avd;

  ka_evt_t evt_walk, evt_match, evt_out, evt_all;

  // ---------------------------------------------------------------------------
  // KEY
  // ---------------------------------------------------------------------------
  kt_acl_key u_key (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .port_mode_i   (port_mode),
    .s_pkt_tdata_i (s_pkt_tdata_i),
    .s_pkt_tkeep_i (s_pkt_tkeep_i),
    .s_pkt_tuser_i (s_pkt_tuser_i),
    .s_pkt_tlast_i (s_pkt_tlast_i),
    .s_pkt_tvalid_i(s_pkt_tvalid_i),
    .s_pkt_tready_o(s_pkt_tready_o),
    .m_pkt_tdata_o (m_pkt_tdata_o),
    .m_pkt_tkeep_o (m_pkt_tkeep_o),
    .m_pkt_tuser_o (m_pkt_tuser_o),
    .m_pkt_tlast_o (m_pkt_tlast_o),
    .m_pkt_tvalid_o(m_pkt_tvalid_o),
    .m_pkt_tready_i(m_pkt_tready_i),
    .key_valid_o   (key_valid),
    .key_ready_i   (key_ready),
    .key_o         (key),
    .kind_o        (kind),
    .in_stall_o    (in_stall)
  );

  // ---------------------------------------------------------------------------
  // WALK
  // ---------------------------------------------------------------------------
  kt_acl_walk u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .key_valid_i    (key_valid),
    .key_ready_o    (key_ready),
    .key_i          (key),
    .kind_i         (kind),
    .credit_i       (credit),
    .reserve_o      (reserve),
    .force_slot_i   (force_slot),
    .phase_o        (phase),
    .node_wr_valid_i(node_wr_valid),
    .node_wr_level_i(node_wr_level),
    .node_wr_index_i(node_wr_index),
    .node_wr_row_i  (node_wr_row),
    .node_wr_done_o (node_wr_done),
    .shadow_i       (shadow),
    .commit_req_i   (commit_req),
    .rule_wr_valid_i(rule_wr_valid),
    .commit_done_o  (commit_done),
    .old_live_o     (old_live),
    .programmed_o   (programmed),
    .generation_o   (generation),
    .res_valid_o    (res_valid),
    .res_o          (res),
    .evt_o          (evt_walk)
  );

  // ---------------------------------------------------------------------------
  // MATCH
  // ---------------------------------------------------------------------------
  kt_acl_match u_match (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .phase_i        (phase),
    .res_valid_i    (res_valid),
    .res_i          (res),
    .rule_wr_valid_i(rule_wr_valid),
    .rule_wr_slot_i (rule_wr_slot),
    .rule_wr_row_i  (rule_wr_row),
    .rule_wr_done_o (rule_wr_done),
    .force_slot_o   (force_slot),
    .push_o         (push),
    .avd_o          (avd),
    .evt_o          (evt_match)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT QUEUE
  // ---------------------------------------------------------------------------
  kt_acl_out u_out (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .credit_o      (credit),
    .reserve_i     (reserve),
    .push_i        (push),
    .avd_i         (avd),
    .m_avd_tdata_o (m_avd_tdata_o),
    .m_avd_tvalid_o(m_avd_tvalid_o),
    .m_avd_tready_i(m_avd_tready_i),
    .evt_o         (evt_out)
  );

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  assign evt_all = evt_walk | evt_match | evt_out;

  kt_acl_regs u_regs (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .paddr_i        (paddr_i),
    .psel_i         (psel_i),
    .penable_i      (penable_i),
    .pwrite_i       (pwrite_i),
    .pwdata_i       (pwdata_i),
    .pstrb_i        (pstrb_i),
    .pprot_i        (pprot_i),
    .prdata_o       (prdata_o),
    .pready_o       (pready_o),
    .pslverr_o      (pslverr_o),
    .port_mode_o    (port_mode),
    .node_wr_valid_o(node_wr_valid),
    .node_wr_level_o(node_wr_level),
    .node_wr_index_o(node_wr_index),
    .node_wr_row_o  (node_wr_row),
    .node_wr_done_i (node_wr_done),
    .rule_wr_valid_o(rule_wr_valid),
    .rule_wr_slot_o (rule_wr_slot),
    .rule_wr_row_o  (rule_wr_row),
    .rule_wr_done_i (rule_wr_done),
    .shadow_o       (shadow),
    .commit_req_o   (commit_req),
    .commit_done_i  (commit_done),
    .old_live_i     (old_live),
    .programmed_i   (programmed),
    .generation_i   (generation),
    .evt_i          (evt_all),
    .in_stall_i     (in_stall)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(avd_hold, m_avd_tvalid_o && !m_avd_tready_i |=> m_avd_tvalid_o && $stable
                       (m_avd_tdata_o), clk_i, rst_n)
  `KT_ASSERT(pkt_hold, m_pkt_tvalid_o && !m_pkt_tready_i |=> m_pkt_tvalid_o && $stable
                       (m_pkt_tdata_o), clk_i, rst_n)
  `KT_ASSERT(commit_done_requested, commit_done |-> commit_req, clk_i, rst_n)
  `KT_ASSERT_KNOWN(ready_known, {s_pkt_tready_o, pready_o, m_pkt_tvalid_o, m_avd_tvalid_o}, clk_i,
                   rst_n)
  `KT_ASSERT(quiet_in_reset,
             !rst_ni && !$past(rst_ni)
             |-> !s_pkt_tready_o && !m_pkt_tvalid_o && !m_avd_tvalid_o && !pready_o, clk_i, 1'b1)

endmodule
