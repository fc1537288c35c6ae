// Kithairon-MAP inline flow-anomaly classifier.
`include "kt_assert.svh"

module kt_top
  import kt_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic [KT_TIME_NS_W-1:0] time_ns_i,

  // Receive stream
  input  logic [KT_DATA_W-1:0] s_axis_tdata_i,
  input  logic [KT_KEEP_W-1:0] s_axis_tkeep_i,
  input  logic [KT_USER_W-1:0] s_axis_tuser_i,
  input  logic                 s_axis_tlast_i,
  input  logic                 s_axis_tvalid_i,
  output logic                 s_axis_tready_o,

  // Packet stream out
  output logic [KT_DATA_W-1:0] m_pkt_tdata_o,
  output logic [KT_KEEP_W-1:0] m_pkt_tkeep_o,
  output logic [KT_USER_W-1:0] m_pkt_tuser_o,
  output logic                 m_pkt_tlast_o,
  output logic                 m_pkt_tvalid_o,
  input  logic                 m_pkt_tready_i,

  // Verdicts
  output logic [KT_VRD_W-1:0] m_vrd_tdata_o,
  output logic                m_vrd_tvalid_o,
  input  logic                m_vrd_tready_i,

  // Feature export
  output logic [KT_EXP_W-1:0] m_exp_tdata_o,
  output logic                m_exp_tvalid_o,
  input  logic                m_exp_tready_i,

  // APB4
  input  logic [KT_APB_ADDR_W-1:0] paddr_i,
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

  localparam int unsigned MetaLevelW = $clog2(KT_META_DEPTH + 1);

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
  kt_cfg_t                   cfg;
  logic     [ KT_TIME_W-1:0] age_timeout;
  logic     [ KT_TIME_W-1:0] age_interval;
  logic                      flush_start;
  logic                      flush_busy;
  logic                      init_done;
  logic                      first_hold;
  logic                      rx_enable;

  logic                      meta_push;
  kt_meta_t                  meta_push_data;
  logic                      meta_valid;
  kt_meta_t                  meta_head;
  logic                      meta_pop;
  logic     [MetaLevelW-1:0] meta_level;
  logic                      parser_busy;

  logic [KT_TIME_W-1:0] now_d, now_q;
  kt_alu_op_t                      alu_op;
  kt_stats_t                       alu_stats;
  kt_alu_res_t                     alu_res;
  kt_ent_req_t                     ent_req;
  kt_ent_res_t                     ent_res;
  kt_tree_in_t                     tree_in;
  logic                            vrd_push;
  kt_verdict_t                     vrd_push_data;
  logic                            exp_push;
  kt_export_t                      exp_push_data;
  logic                            vrd_credit;
  logic                            exp_credit;
  logic        [     KT_OCC_W-1:0] occupancy;
  logic                            pipe_idle;

  logic                            node_we;
  logic                            node_bank;
  logic        [KT_NODE_IDX_W-1:0] node_idx;
  kt_node_t                        node_wdata;
  logic                            node_rbank;
  logic        [KT_NODE_IDX_W-1:0] node_ridx;
  kt_node_t                        node_rdata;

  kt_evt_t evt_parser, evt_hold, evt_pipe, evt_vrd, evt_exp, evt_all;

  // ---------------------------------------------------------------------------
  // TIME BASE
  // ---------------------------------------------------------------------------
  // Scanner ops take their time from this register. The scale only changes
  // while the table is empty, so a one-cycle lag after a change is harmless.
  assign now_d = KT_TIME_W'(time_ns_i >> cfg.tscale);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_d;
    end
  end

  // ---------------------------------------------------------------------------
  // PARSER AND METADATA FIFO
  // ---------------------------------------------------------------------------
  // First beats are admitted after the sweep and outside the access phase of
  // a TSCALE write. The parser counts stalls only while it is enabled, so the
  // stalls of a TSCALE hold are counted here.
  assign rx_enable = init_done && !first_hold;

  always_comb begin
    evt_hold          = '0;
    evt_hold.rx_stall = init_done && first_hold && s_axis_tvalid_i && !s_axis_tready_o;
  end

  kt_rx_parser u_rx_parser (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .time_ns_i      (time_ns_i),
    .cfg_i          (cfg),
    .enable_i       (rx_enable),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tkeep_i (s_axis_tkeep_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .s_axis_tlast_i (s_axis_tlast_i),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tready_o(s_axis_tready_o),
    .m_pkt_tdata_o  (m_pkt_tdata_o),
    .m_pkt_tkeep_o  (m_pkt_tkeep_o),
    .m_pkt_tuser_o  (m_pkt_tuser_o),
    .m_pkt_tlast_o  (m_pkt_tlast_o),
    .m_pkt_tvalid_o (m_pkt_tvalid_o),
    .m_pkt_tready_i (m_pkt_tready_i),
    .meta_level_i   (meta_level),
    .meta_push_o    (meta_push),
    .meta_o         (meta_push_data),
    .meta_set_o     (),
    .key_full_o     (),
    .key_kind_o     (),
    .busy_o         (parser_busy),
    .evt_o          (evt_parser)
  );

  kt_meta_fifo u_meta_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .push_i (meta_push),
    .data_i (meta_push_data),
    .pop_i  (meta_pop),
    .valid_o(meta_valid),
    .data_o (meta_head),
    .level_o(meta_level)
  );

  // ---------------------------------------------------------------------------
  // ENTROPY (started at issue)
  // ---------------------------------------------------------------------------
  always_comb begin
    ent_req           = '0;
    ent_req.valid     = meta_pop;
    ent_req.payload   = meta_head.payload;
    ent_req.pay_bytes = meta_head.pay_bytes;
    ent_req.ent_m     = meta_head.ent_m;
    ent_req.ent_n     = meta_head.ent_n;
    ent_req.thr       = meta_head.ent_thr;
  end

  kt_entropy u_entropy (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .req_i (ent_req),
    .res_o (ent_res)
  );

  // ---------------------------------------------------------------------------
  // UPDATE PIPELINE, FLOW TABLE AND SCANNER
  // ---------------------------------------------------------------------------
  kt_update_pipe u_update_pipe (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .now_i         (now_q),
    .age_timeout_i (age_timeout),
    .age_interval_i(age_interval),
    .flush_i       (flush_start),
    .flush_busy_o  (flush_busy),
    .init_done_o   (init_done),
    .meta_valid_i  (meta_valid),
    .meta_i        (meta_head),
    .meta_pop_o    (meta_pop),
    .ent_res_i     (ent_res),
    .alu_op_o      (alu_op),
    .alu_stats_o   (alu_stats),
    .alu_res_i     (alu_res),
    .tree_o        (tree_in),
    .exp_push_o    (exp_push),
    .exp_o         (exp_push_data),
    .vrd_credit_i  (vrd_credit),
    .exp_credit_i  (exp_credit),
    .occupancy_o   (occupancy),
    .idle_o        (pipe_idle),
    .evt_o         (evt_pipe)
  );

  kt_feature_alu u_feature_alu (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .op_i   (alu_op),
    .stats_i(alu_stats),
    .res_o  (alu_res)
  );

  // ---------------------------------------------------------------------------
  // TREE AND OUTPUTS
  // ---------------------------------------------------------------------------
  kt_tree u_tree (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .in_i        (tree_in),
    .vrd_valid_o (vrd_push),
    .vrd_o       (vrd_push_data),
    .node_we_i   (node_we),
    .node_bank_i (node_bank),
    .node_idx_i  (node_idx),
    .node_wdata_i(node_wdata),
    .node_rbank_i(node_rbank),
    .node_ridx_i (node_ridx),
    .node_rdata_o(node_rdata)
  );

  kt_verdict u_verdict (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .push_i        (vrd_push),
    .data_i        (vrd_push_data),
    .m_vrd_tdata_o (m_vrd_tdata_o),
    .m_vrd_tvalid_o(m_vrd_tvalid_o),
    .m_vrd_tready_i(m_vrd_tready_i),
    .credit_o      (vrd_credit),
    .evt_o         (evt_vrd)
  );

  kt_export u_export (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .push_i        (exp_push),
    .data_i        (exp_push_data),
    .m_exp_tdata_o (m_exp_tdata_o),
    .m_exp_tvalid_o(m_exp_tvalid_o),
    .m_exp_tready_i(m_exp_tready_i),
    .credit_o      (exp_credit),
    .evt_o         (evt_exp)
  );

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  assign evt_all = evt_parser | evt_hold | evt_pipe | evt_vrd | evt_exp;

  kt_regs u_regs (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .paddr_i       (paddr_i),
    .psel_i        (psel_i),
    .penable_i     (penable_i),
    .pwrite_i      (pwrite_i),
    .pwdata_i      (pwdata_i),
    .pstrb_i       (pstrb_i),
    .pprot_i       (pprot_i),
    .prdata_o      (prdata_o),
    .pready_o      (pready_o),
    .pslverr_o     (pslverr_o),
    .cfg_o         (cfg),
    .age_timeout_o (age_timeout),
    .age_interval_o(age_interval),
    .flush_o       (flush_start),
    .first_hold_o  (first_hold),
    .flush_busy_i  (flush_busy),
    .init_done_i   (init_done),
    .occupancy_i   (occupancy),
    .parser_busy_i (parser_busy),
    .meta_valid_i  (meta_valid),
    .pipe_idle_i   (pipe_idle),
    .tree_done_i   (vrd_push),
    .tree_bank_i   (vrd_push_data.flags.bank),
    .evt_i         (evt_all),
    .node_we_o     (node_we),
    .node_bank_o   (node_bank),
    .node_idx_o    (node_idx),
    .node_wdata_o  (node_wdata),
    .node_rbank_o  (node_rbank),
    .node_ridx_o   (node_ridx),
    .node_rdata_i  (node_rdata)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(vrd_hold, m_vrd_tvalid_o && !m_vrd_tready_i |=> m_vrd_tvalid_o && $stable
                       (m_vrd_tdata_o), clk_i, rst_n)
  `KT_ASSERT(exp_hold, m_exp_tvalid_o && !m_exp_tready_i |=> m_exp_tvalid_o && $stable
                       (m_exp_tdata_o), clk_i, rst_n)
  `KT_ASSERT(pkt_hold, m_pkt_tvalid_o && !m_pkt_tready_i |=> m_pkt_tvalid_o && $stable
                       (m_pkt_tdata_o), clk_i, rst_n)
  `KT_ASSERT_ALWAYS(hold_no_first_beat, !(first_hold && evt_parser.rx_pkt), clk_i, rst_n)
  `KT_ASSERT_KNOWN(ready_known, {s_axis_tready_o, pready_o, m_vrd_tvalid_o, m_exp_tvalid_o,
                                 m_pkt_tvalid_o}, clk_i, rst_n)

  `KT_COVER(hold_stalls_first_beat, first_hold && init_done && s_axis_tvalid_i && !s_axis_tready_o,
            clk_i, rst_n)

endmodule
