// Reset test of the synthesized policer engine from an unknown start.

module tb_pol_reset_x;

  localparam int SweepLimit = 8192;  // cycles after release for s_pkt_tready_o to rise
  localparam int Outputs = 6;

  // s_pkt_tready_o ends the sweep. s_vrd_tready_o waits for the record of a
  // frame as well, so with no traffic it stays low.
  localparam int ReadyOutput = 1;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  `include "reset_x_signals.svh"

  logic [ 63:0] vrd_tdata;
  logic         vrd_tvalid;
  logic         vrd_tready;
  logic [127:0] pvd_tdata;
  logic         pvd_tvalid;
  logic         pvd_tready;

  kt_pol_top u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .time_ns_i     (time_ns),
    .s_vrd_tdata_i (vrd_tdata),
    .s_vrd_tvalid_i(vrd_tvalid),
    .s_vrd_tready_o(vrd_tready),
    .s_pkt_tdata_i (s_tdata),
    .s_pkt_tkeep_i (s_tkeep),
    .s_pkt_tuser_i (s_tuser),
    .s_pkt_tlast_i (s_tlast),
    .s_pkt_tvalid_i(s_tvalid),
    .s_pkt_tready_o(s_tready),
    .m_pkt_tdata_o (pkt_tdata),
    .m_pkt_tkeep_o (pkt_tkeep),
    .m_pkt_tuser_o (pkt_tuser),
    .m_pkt_tlast_o (pkt_tlast),
    .m_pkt_tvalid_o(pkt_tvalid),
    .m_pkt_tready_i(pkt_tready),
    .m_pvd_tdata_o (pvd_tdata),
    .m_pvd_tvalid_o(pvd_tvalid),
    .m_pvd_tready_i(pvd_tready),
    .paddr_i       (paddr),
    .psel_i        (psel),
    .penable_i     (penable),
    .pwrite_i      (pwrite),
    .pwdata_i      (pwdata),
    .pstrb_i       (pstrb),
    .pprot_i       (pprot),
    .prdata_o      (prdata),
    .pready_o      (pready),
    .pslverr_o     (pslverr)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS UNDER CHECK
  // ---------------------------------------------------------------------------
  // The first five must be low in reset, pslverr_o only known
  string names[Outputs] = '{
      "s_vrd_tready_o",
      "s_pkt_tready_o",
      "m_pkt_tvalid_o",
      "m_pvd_tvalid_o",
      "pready_o",
      "pslverr_o"
  };
  logic [Outputs-1:0] outputs;
  assign outputs = {pslverr, pready, pvd_tvalid, pkt_tvalid, s_tready, vrd_tready};

  // Data outputs, most of them from unreset registers
  wire [450:0] data_outputs = {pkt_tdata, pkt_tkeep, pkt_tuser, pkt_tlast, pvd_tdata, prdata};

  // ---------------------------------------------------------------------------
  // INPUTS OF THIS BLOCK
  // ---------------------------------------------------------------------------
  initial begin
    vrd_tvalid = 1'b0;
    pvd_tready = 1'b1;
    vrd_tdata = 'x;
  end

  `include "reset_x_checks.svh"

endmodule
