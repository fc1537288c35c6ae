// Reset test of the synthesized ACL from an unknown start.

module tb_acl_reset_x;

  // The ACL does not sweep its memories, so s_pkt_tready_o rises one cycle
  // after the internal reset's release and is low until then. The loop of
  // the shared checks runs on past that to cover the cycles after the rise.
  localparam int ReleaseCycles = 2;  // rst_ni high to the internal reset's release
  localparam int ReadyBound = ReleaseCycles + 1;  // cycles after release for s_pkt_tready_o
  localparam int SweepLimit = ReadyBound + 1 + 64;
  localparam int Outputs = 5;
  localparam int ReadyOutput = 0;  // s_pkt_tready_o

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  `include "reset_x_signals.svh"

  logic [63:0] avd_tdata;
  logic        avd_tvalid;
  logic        avd_tready;

  kt_acl_top u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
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
    .m_avd_tdata_o (avd_tdata),
    .m_avd_tvalid_o(avd_tvalid),
    .m_avd_tready_i(avd_tready),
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
  // The first four must be low in reset, pslverr_o only known
  string names[Outputs] = '{
      "s_pkt_tready_o",
      "m_pkt_tvalid_o",
      "m_avd_tvalid_o",
      "pready_o",
      "pslverr_o"
  };
  logic [Outputs-1:0] outputs;
  assign outputs = {pslverr, pready, avd_tvalid, pkt_tvalid, s_tready};

  // Data outputs, most of them from unreset registers
  wire [386:0] data_outputs = {pkt_tdata, pkt_tkeep, pkt_tuser, pkt_tlast, avd_tdata, prdata};

  // ---------------------------------------------------------------------------
  // INPUTS OF THIS BLOCK
  // ---------------------------------------------------------------------------
  initial avd_tready = 1'b1;

  `include "reset_x_checks.svh"

  // ---------------------------------------------------------------------------
  // RELEASE TIMING
  // ---------------------------------------------------------------------------
  // Until the internal reset is released every output under check but
  // pslverr_o stays low, and s_pkt_tready_o rises exactly at ReadyBound.
  initial begin
    wait (release_cycle >= 0);
    for (int offset = 0; offset <= ReadyBound; offset++) begin
      wait (cycle == release_cycle + offset);
      #(Period / 8);
      if (offset < ReleaseCycles && outputs[Outputs-2:0] !== '0) begin
        errors++;
        $error("cycle %0d: %b before the internal reset is released", cycle, outputs[Outputs-2:0]);
      end
      if (offset >= ReadyBound - 1 && s_tready !== (offset == ReadyBound)) begin
        errors++;
        $error("cycle %0d: s_pkt_tready_o is %b, %0d cycles after release", cycle, s_tready,
               offset);
      end
    end
  end

endmodule
