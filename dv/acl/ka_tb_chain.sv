// Testbench wrapper of kt_top, kt_pol_top and kt_acl_top in a chain.
module ka_tb_chain (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic [  63:0] time_ns_i,
  input  logic          chain_i,

  // kt_top receive stream
  input  logic [255:0]  rx_tdata_i,
  input  logic [ 31:0]  rx_tkeep_i,
  input  logic [  1:0]  rx_tuser_i,
  input  logic          rx_tlast_i,
  input  logic          rx_tvalid_i,
  output logic          rx_tready_o,

  // Engine inputs when chain_i is low
  input  logic [255:0]  d_pkt_tdata_i,
  input  logic [ 31:0]  d_pkt_tkeep_i,
  input  logic [  1:0]  d_pkt_tuser_i,
  input  logic          d_pkt_tlast_i,
  input  logic          d_pkt_tvalid_i,
  input  logic [  63:0] d_vrd_tdata_i,
  input  logic          d_vrd_tvalid_i,

  // Engine inputs as seen at its ports
  output logic [255:0]  mon_pkt_tdata_o,
  output logic [ 31:0]  mon_pkt_tkeep_o,
  output logic [  1:0]  mon_pkt_tuser_o,
  output logic          mon_pkt_tlast_o,
  output logic          mon_pkt_tvalid_o,
  output logic          mon_pkt_tready_o,
  output logic [  63:0] mon_vrd_tdata_o,
  output logic          mon_vrd_tvalid_o,
  output logic          mon_vrd_tready_o,

  // Engine m_pkt as the ACL takes it, valid only in a transfer cycle
  output logic [255:0]  m_pkt_tdata_o,
  output logic [ 31:0]  m_pkt_tkeep_o,
  output logic [  1:0]  m_pkt_tuser_o,
  output logic          m_pkt_tlast_o,
  output logic          m_pkt_tvalid_o,
  input  logic          m_pkt_tready_i,  // unused, the ACL's s_pkt_tready_o stands in
  output logic [127:0]  m_pvd_tdata_o,
  output logic          m_pvd_tvalid_o,
  input  logic          m_pvd_tready_i,

  // kt_top export stream, drained
  output logic          m_exp_tvalid_o,
  input  logic          m_exp_tready_i,

  // kt_top APB
  input  logic [  11:0] t_paddr_i,
  input  logic          t_psel_i,
  input  logic          t_penable_i,
  input  logic          t_pwrite_i,
  input  logic [  31:0] t_pwdata_i,
  input  logic [   3:0] t_pstrb_i,
  output logic [  31:0] t_prdata_o,
  output logic          t_pready_o,
  output logic          t_pslverr_o,

  // Engine APB
  input  logic [  11:0] e_paddr_i,
  input  logic          e_psel_i,
  input  logic          e_penable_i,
  input  logic          e_pwrite_i,
  input  logic [  31:0] e_pwdata_i,
  input  logic [   3:0] e_pstrb_i,
  input  logic [   2:0] e_pprot_i,
  output logic [  31:0] e_prdata_o,
  output logic          e_pready_o,
  output logic          e_pslverr_o,

  // ACL outputs
  output logic [255:0]  a_pkt_tdata_o,
  output logic [ 31:0]  a_pkt_tkeep_o,
  output logic [  1:0]  a_pkt_tuser_o,
  output logic          a_pkt_tlast_o,
  output logic          a_pkt_tvalid_o,
  input  logic          a_pkt_tready_i,
  output logic [ 63:0]  a_avd_tdata_o,
  output logic          a_avd_tvalid_o,
  input  logic          a_avd_tready_i,

  // ACL APB
  input  logic [  11:0] a_paddr_i,
  input  logic          a_psel_i,
  input  logic          a_penable_i,
  input  logic          a_pwrite_i,
  input  logic [  31:0] a_pwdata_i,
  input  logic [   3:0] a_pstrb_i,
  input  logic [   2:0] a_pprot_i,
  output logic [  31:0] a_prdata_o,
  output logic          a_pready_o,
  output logic          a_pslverr_o
);

  // KT_TOP AND ENGINE
  logic [255:0] e_pkt_tdata;
  logic [ 31:0] e_pkt_tkeep;
  logic [  1:0] e_pkt_tuser;
  logic         e_pkt_tlast;
  logic         e_pkt_tvalid;
  logic         acl_pkt_tready;
  logic         unused_pkt_tready;

  assign unused_pkt_tready = m_pkt_tready_i;

  kp_tb_chain u_chain (
    .clk_i,
    .rst_ni,
    .time_ns_i,
    .chain_i,
    .rx_tdata_i,
    .rx_tkeep_i,
    .rx_tuser_i,
    .rx_tlast_i,
    .rx_tvalid_i,
    .rx_tready_o,
    .d_pkt_tdata_i,
    .d_pkt_tkeep_i,
    .d_pkt_tuser_i,
    .d_pkt_tlast_i,
    .d_pkt_tvalid_i,
    .d_vrd_tdata_i,
    .d_vrd_tvalid_i,
    .mon_pkt_tdata_o,
    .mon_pkt_tkeep_o,
    .mon_pkt_tuser_o,
    .mon_pkt_tlast_o,
    .mon_pkt_tvalid_o,
    .mon_pkt_tready_o,
    .mon_vrd_tdata_o,
    .mon_vrd_tvalid_o,
    .mon_vrd_tready_o,
    .m_pkt_tdata_o (e_pkt_tdata),
    .m_pkt_tkeep_o (e_pkt_tkeep),
    .m_pkt_tuser_o (e_pkt_tuser),
    .m_pkt_tlast_o (e_pkt_tlast),
    .m_pkt_tvalid_o(e_pkt_tvalid),
    .m_pkt_tready_i(acl_pkt_tready),
    .m_pvd_tdata_o,
    .m_pvd_tvalid_o,
    .m_pvd_tready_i,
    .m_exp_tvalid_o,
    .m_exp_tready_i,
    .t_paddr_i,
    .t_psel_i,
    .t_penable_i,
    .t_pwrite_i,
    .t_pwdata_i,
    .t_pstrb_i,
    .t_prdata_o,
    .t_pready_o,
    .t_pslverr_o,
    .e_paddr_i,
    .e_psel_i,
    .e_penable_i,
    .e_pwrite_i,
    .e_pwdata_i,
    .e_pstrb_i,
    .e_pprot_i,
    .e_prdata_o,
    .e_pready_o,
    .e_pslverr_o
  );

  // ENGINE TO ACL MONITOR
  // The engine's harness counts a transfer wherever valid meets its own
  // ready, so valid is shown only when the ACL takes the beat.
  assign m_pkt_tdata_o  = e_pkt_tdata;
  assign m_pkt_tkeep_o  = e_pkt_tkeep;
  assign m_pkt_tuser_o  = e_pkt_tuser;
  assign m_pkt_tlast_o  = e_pkt_tlast;
  assign m_pkt_tvalid_o = e_pkt_tvalid & acl_pkt_tready;

  // ACL
  kt_acl_top u_acl (
    .clk_i,
    .rst_ni,
    .s_pkt_tdata_i (e_pkt_tdata),
    .s_pkt_tkeep_i (e_pkt_tkeep),
    .s_pkt_tuser_i (e_pkt_tuser),
    .s_pkt_tlast_i (e_pkt_tlast),
    .s_pkt_tvalid_i(e_pkt_tvalid),
    .s_pkt_tready_o(acl_pkt_tready),
    .m_pkt_tdata_o (a_pkt_tdata_o),
    .m_pkt_tkeep_o (a_pkt_tkeep_o),
    .m_pkt_tuser_o (a_pkt_tuser_o),
    .m_pkt_tlast_o (a_pkt_tlast_o),
    .m_pkt_tvalid_o(a_pkt_tvalid_o),
    .m_pkt_tready_i(a_pkt_tready_i),
    .m_avd_tdata_o (a_avd_tdata_o),
    .m_avd_tvalid_o(a_avd_tvalid_o),
    .m_avd_tready_i(a_avd_tready_i),
    .paddr_i       (a_paddr_i),
    .psel_i        (a_psel_i),
    .penable_i     (a_penable_i),
    .pwrite_i      (a_pwrite_i),
    .pwdata_i      (a_pwdata_i),
    .pstrb_i       (a_pstrb_i),
    .pprot_i       (a_pprot_i),
    .prdata_o      (a_prdata_o),
    .pready_o      (a_pready_o),
    .pslverr_o     (a_pslverr_o)
  );

endmodule
