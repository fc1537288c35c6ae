// Testbench wrapper of kt_top chained to kt_pol_top, or kt_pol_top fed directly.
module kp_tb_chain (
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

  // Engine outputs
  output logic [255:0]  m_pkt_tdata_o,
  output logic [ 31:0]  m_pkt_tkeep_o,
  output logic [  1:0]  m_pkt_tuser_o,
  output logic          m_pkt_tlast_o,
  output logic          m_pkt_tvalid_o,
  input  logic          m_pkt_tready_i,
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
  output logic          e_pslverr_o
);

  // KT_TOP
  logic [255:0] k_pkt_tdata;
  logic [ 31:0] k_pkt_tkeep;
  logic [  1:0] k_pkt_tuser;
  logic         k_pkt_tlast;
  logic         k_pkt_tvalid;
  logic [ 63:0] k_vrd_tdata;
  logic         k_vrd_tvalid;
  logic [255:0] k_exp_tdata;
  logic         s_pkt_tready;
  logic         s_vrd_tready;

  kt_top u_top (
    .clk_i,
    .rst_ni,
    .time_ns_i,
    .s_axis_tdata_i (rx_tdata_i),
    .s_axis_tkeep_i (rx_tkeep_i),
    .s_axis_tuser_i (rx_tuser_i),
    .s_axis_tlast_i (rx_tlast_i),
    .s_axis_tvalid_i(rx_tvalid_i),
    .s_axis_tready_o(rx_tready_o),
    .m_pkt_tdata_o  (k_pkt_tdata),
    .m_pkt_tkeep_o  (k_pkt_tkeep),
    .m_pkt_tuser_o  (k_pkt_tuser),
    .m_pkt_tlast_o  (k_pkt_tlast),
    .m_pkt_tvalid_o (k_pkt_tvalid),
    .m_pkt_tready_i (chain_i & s_pkt_tready),
    .m_vrd_tdata_o  (k_vrd_tdata),
    .m_vrd_tvalid_o (k_vrd_tvalid),
    .m_vrd_tready_i (chain_i & s_vrd_tready),
    .m_exp_tdata_o  (k_exp_tdata),
    .m_exp_tvalid_o (m_exp_tvalid_o),
    .m_exp_tready_i,
    .paddr_i        (t_paddr_i),
    .psel_i         (t_psel_i),
    .penable_i      (t_penable_i),
    .pwrite_i       (t_pwrite_i),
    .pwdata_i       (t_pwdata_i),
    .pstrb_i        (t_pstrb_i),
    .pprot_i        (3'b000),
    .prdata_o       (t_prdata_o),
    .pready_o       (t_pready_o),
    .pslverr_o      (t_pslverr_o)
  );

  // ENGINE INPUT SELECT
  assign mon_pkt_tdata_o  = chain_i ? k_pkt_tdata : d_pkt_tdata_i;
  assign mon_pkt_tkeep_o  = chain_i ? k_pkt_tkeep : d_pkt_tkeep_i;
  assign mon_pkt_tuser_o  = chain_i ? k_pkt_tuser : d_pkt_tuser_i;
  assign mon_pkt_tlast_o  = chain_i ? k_pkt_tlast : d_pkt_tlast_i;
  assign mon_pkt_tvalid_o = chain_i ? k_pkt_tvalid : d_pkt_tvalid_i;
  assign mon_pkt_tready_o = s_pkt_tready;
  assign mon_vrd_tdata_o  = chain_i ? k_vrd_tdata : d_vrd_tdata_i;
  assign mon_vrd_tvalid_o = chain_i ? k_vrd_tvalid : d_vrd_tvalid_i;
  assign mon_vrd_tready_o = s_vrd_tready;

  // ENGINE
  kt_pol_top u_pol (
    .clk_i,
    .rst_ni,
    .time_ns_i,
    .s_vrd_tdata_i (mon_vrd_tdata_o),
    .s_vrd_tvalid_i(mon_vrd_tvalid_o),
    .s_vrd_tready_o(s_vrd_tready),
    .s_pkt_tdata_i (mon_pkt_tdata_o),
    .s_pkt_tkeep_i (mon_pkt_tkeep_o),
    .s_pkt_tuser_i (mon_pkt_tuser_o),
    .s_pkt_tlast_i (mon_pkt_tlast_o),
    .s_pkt_tvalid_i(mon_pkt_tvalid_o),
    .s_pkt_tready_o(s_pkt_tready),
    .m_pkt_tdata_o,
    .m_pkt_tkeep_o,
    .m_pkt_tuser_o,
    .m_pkt_tlast_o,
    .m_pkt_tvalid_o,
    .m_pkt_tready_i,
    .m_pvd_tdata_o,
    .m_pvd_tvalid_o,
    .m_pvd_tready_i,
    .paddr_i       (e_paddr_i),
    .psel_i        (e_psel_i),
    .penable_i     (e_penable_i),
    .pwrite_i      (e_pwrite_i),
    .pwdata_i      (e_pwdata_i),
    .pstrb_i       (e_pstrb_i),
    .pprot_i       (e_pprot_i),
    .prdata_o      (e_prdata_o),
    .pready_o      (e_pready_o),
    .pslverr_o     (e_pslverr_o)
  );

  logic unused_exp;
  assign unused_exp = ^k_exp_tdata;

endmodule
