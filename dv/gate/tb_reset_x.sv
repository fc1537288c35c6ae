// Reset test of the synthesized netlist from an unknown start.

module tb;

  localparam int SweepLimit = 4096;  // cycles after release for tready to rise
  localparam int Outputs = 6;
  localparam int ReadyOutput = 0;  // s_axis_tready_o ends the sweep

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  `include "reset_x_signals.svh"

  logic [ 63:0] vrd_tdata;
  logic         vrd_tvalid;
  logic         vrd_tready;
  logic [255:0] exp_tdata;
  logic         exp_tvalid;
  logic         exp_tready;

  kt_top u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .time_ns_i      (time_ns),
    .s_axis_tdata_i (s_tdata),
    .s_axis_tkeep_i (s_tkeep),
    .s_axis_tuser_i (s_tuser),
    .s_axis_tlast_i (s_tlast),
    .s_axis_tvalid_i(s_tvalid),
    .s_axis_tready_o(s_tready),
    .m_pkt_tdata_o  (pkt_tdata),
    .m_pkt_tkeep_o  (pkt_tkeep),
    .m_pkt_tuser_o  (pkt_tuser),
    .m_pkt_tlast_o  (pkt_tlast),
    .m_pkt_tvalid_o (pkt_tvalid),
    .m_pkt_tready_i (pkt_tready),
    .m_vrd_tdata_o  (vrd_tdata),
    .m_vrd_tvalid_o (vrd_tvalid),
    .m_vrd_tready_i (vrd_tready),
    .m_exp_tdata_o  (exp_tdata),
    .m_exp_tvalid_o (exp_tvalid),
    .m_exp_tready_i (exp_tready),
    .paddr_i        (paddr),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .prdata_o       (prdata),
    .pready_o       (pready),
    .pslverr_o      (pslverr)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS UNDER CHECK
  // ---------------------------------------------------------------------------
  // The first five must be low in reset, pslverr_o only known
  string names[Outputs] = '{
      "s_axis_tready_o",
      "m_pkt_tvalid_o",
      "m_vrd_tvalid_o",
      "m_exp_tvalid_o",
      "pready_o",
      "pslverr_o"
  };
  logic [Outputs-1:0] outputs;
  assign outputs = {pslverr, pready, exp_tvalid, vrd_tvalid, pkt_tvalid, s_tready};

  // Data outputs, most of them from unreset registers
  wire [642:0] data_outputs = {
    pkt_tdata, pkt_tkeep, pkt_tuser, pkt_tlast, vrd_tdata, exp_tdata, prdata
  };

  // ---------------------------------------------------------------------------
  // INPUTS OF THIS BLOCK
  // ---------------------------------------------------------------------------
  initial begin
    vrd_tready = 1'b1;
    exp_tready = 1'b1;
  end

  `include "reset_x_checks.svh"

endmodule
