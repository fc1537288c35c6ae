// Kithairon-MAP policer and pacing engine behind kt_top.
`include "kt_assert.svh"

module kt_pol_top
  import kt_pkg::*;
  import kt_pol_pkg::*;
(
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic [KT_TIME_NS_W-1:0] time_ns_i,

  // Verdicts from kt_top
  input  logic [KT_VRD_W-1:0] s_vrd_tdata_i,
  input  logic                s_vrd_tvalid_i,
  output logic                s_vrd_tready_o,

  // Packets from kt_top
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

  // Extended verdicts
  output logic [KP_PVD_W-1:0] m_pvd_tdata_o,
  output logic                m_pvd_tvalid_o,
  input  logic                m_pvd_tready_i,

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
  kp_cfg_t                                      cfg;
  kp_class_map_t                                class_map;
  kp_profile_set_t                              profiles;
  logic            [KP_TOL_W-1:0]               max_tol;
  logic                                         init_done;
  logic                                         step_busy;

  logic                                         rec_valid;
  kp_rec_t                                      rec;
  logic                                         rec_pop;
  logic                                         oldest_valid;
  logic            [KP_TAT_W-1:0]               oldest_now;
  logic                                         join_empty;
  logic                                         hold_first;

  logic                                         op_valid;
  kp_op_t                                       op;
  logic                                         op_ready;
  logic                                         held_valid;
  logic            [KP_TAT_W-1:0]               held_now;
  logic                                         rate_hold;

  logic            [ KP_SUBS-1:0]               tbl_rd;
  logic            [ KP_SUBS-1:0][KP_SET_W-1:0] tbl_rd_sets;
  kp_entry_t       [ KP_SUBS-1:0][ KP_WAYS-1:0] tbl_rd_entries;
  logic                                         tbl_wr;
  logic            [KP_SET_W-1:0]               tbl_wr_set;
  logic            [ KP_SUBS-1:0][ KP_WAYS-1:0] tbl_wr_ways;
  kp_entry_t       [ KP_WAYS-1:0]               tbl_wr_entries;

  logic                                         out_credit;
  logic                                         out_reserve;
  logic                                         out_push;
  kp_pvd_t                                      out_pvd;

  kp_evt_t evt_join, evt_rate, evt_pipe, evt_out, evt_all;

  // ---------------------------------------------------------------------------
  // JOIN
  // ---------------------------------------------------------------------------
  kt_pol_join u_join (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .time_ns_i     (time_ns_i),
    .cfg_i         (cfg),
    .hold_first_i  (hold_first),
    .init_done_i   (init_done),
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
    .rec_valid_o   (rec_valid),
    .rec_o         (rec),
    .rec_pop_i     (rec_pop),
    .oldest_valid_o(oldest_valid),
    .oldest_now_o  (oldest_now),
    .empty_o       (join_empty),
    .evt_o         (evt_join)
  );

  // ---------------------------------------------------------------------------
  // RATE
  // ---------------------------------------------------------------------------
  kt_pol_rate u_rate (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .s_vrd_tdata_i (s_vrd_tdata_i),
    .s_vrd_tvalid_i(s_vrd_tvalid_i),
    .s_vrd_tready_o(s_vrd_tready_o),
    .rec_valid_i   (rec_valid),
    .rec_i         (rec),
    .rec_pop_o     (rec_pop),
    .class_map_i   (class_map),
    .profiles_i    (profiles),
    .hold_i        (rate_hold),
    .init_done_i   (init_done),
    .op_valid_o    (op_valid),
    .op_o          (op),
    .op_ready_i    (op_ready),
    .held_valid_o  (held_valid),
    .held_now_o    (held_now),
    .evt_o         (evt_rate)
  );

  // ---------------------------------------------------------------------------
  // PIPE AND TABLE
  // ---------------------------------------------------------------------------
  kt_pol_pipe u_pipe (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .time_ns_i     (time_ns_i),
    .op_valid_i    (op_valid),
    .op_i          (op),
    .op_ready_o    (op_ready),
    .held_valid_i  (held_valid),
    .held_now_i    (held_now),
    .oldest_valid_i(oldest_valid),
    .oldest_now_i  (oldest_now),
    .join_empty_i  (join_empty),
    .max_tol_i     (max_tol),
    .hold_first_o  (hold_first),
    .hold_rate_o   (rate_hold),
    .tbl_rd_o      (tbl_rd),
    .tbl_rd_sets_o (tbl_rd_sets),
    .tbl_entries_i (tbl_rd_entries),
    .tbl_wr_o      (tbl_wr),
    .tbl_wr_set_o  (tbl_wr_set),
    .tbl_wr_ways_o (tbl_wr_ways),
    .tbl_entries_o (tbl_wr_entries),
    .out_credit_i  (out_credit),
    .out_reserve_o (out_reserve),
    .out_push_o    (out_push),
    .out_pvd_o     (out_pvd),
    .init_done_o   (init_done),
    .step_busy_o   (step_busy),
    .evt_o         (evt_pipe)
  );

  kt_pol_table u_table (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .rd_i        (tbl_rd),
    .rd_sets_i   (tbl_rd_sets),
    .rd_entries_o(tbl_rd_entries),
    .wr_i        (tbl_wr),
    .wr_set_i    (tbl_wr_set),
    .wr_ways_i   (tbl_wr_ways),
    .wr_entries_i(tbl_wr_entries)
  );

  // ---------------------------------------------------------------------------
  // OUTPUT QUEUE
  // ---------------------------------------------------------------------------
  kt_pol_out u_out (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .credit_o      (out_credit),
    .reserve_i     (out_reserve),
    .push_i        (out_push),
    .pvd_i         (out_pvd),
    .m_pvd_tdata_o (m_pvd_tdata_o),
    .m_pvd_tvalid_o(m_pvd_tvalid_o),
    .m_pvd_tready_i(m_pvd_tready_i),
    .evt_o         (evt_out)
  );

  // ---------------------------------------------------------------------------
  // REGISTERS
  // ---------------------------------------------------------------------------
  assign evt_all = evt_join | evt_rate | evt_pipe | evt_out;

  kt_pol_regs u_regs (
    .clk_i      (clk_i),
    .rst_ni     (rst_n),
    .paddr_i    (paddr_i),
    .psel_i     (psel_i),
    .penable_i  (penable_i),
    .pwrite_i   (pwrite_i),
    .pwdata_i   (pwdata_i),
    .pstrb_i    (pstrb_i),
    .pprot_i    (pprot_i),
    .prdata_o   (prdata_o),
    .pready_o   (pready_o),
    .pslverr_o  (pslverr_o),
    .cfg_o      (cfg),
    .class_map_o(class_map),
    .profiles_o (profiles),
    .max_tol_o  (max_tol),
    .init_done_i(init_done),
    .step_busy_i(step_busy),
    .evt_i      (evt_all)
  );

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(pvd_hold, m_pvd_tvalid_o && !m_pvd_tready_i |=> m_pvd_tvalid_o && $stable
                       (m_pvd_tdata_o), clk_i, rst_n)
  `KT_ASSERT(pkt_hold, m_pkt_tvalid_o && !m_pkt_tready_i |=> m_pkt_tvalid_o && $stable
                       (m_pkt_tdata_o), clk_i, rst_n)
  `KT_ASSERT(inputs_held_in_sweep, !init_done |-> !s_vrd_tready_o && !s_pkt_tready_o, clk_i, rst_n)
  `KT_ASSERT_KNOWN(ready_known, {s_vrd_tready_o, s_pkt_tready_o, pready_o, m_pkt_tvalid_o,
                                 m_pvd_tvalid_o}, clk_i, rst_n)
  // Checked from the second edge in reset, as in kt_verdict
  `KT_ASSERT(
      quiet_in_reset,
      !rst_ni && !$past(rst_ni)
      |-> !s_vrd_tready_o && !s_pkt_tready_o && !m_pkt_tvalid_o && !m_pvd_tvalid_o && !pready_o,
      clk_i, 1'b1)

endmodule
