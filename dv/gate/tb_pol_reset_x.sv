// Reset test of the synthesized policer engine from an unknown start.

module tb_pol_reset_x;

  localparam realtime Period = 2.083ns;
  localparam int ResetCycles = 6;
  localparam int SweepLimit = 8192;  // cycles after release for s_pkt_tready_o to rise
  localparam int AfterSweep = 64;
  localparam int Outputs = 6;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic         clk;
  logic         rst_n;
  logic [ 63:0] time_ns;
  logic [ 63:0] vrd_tdata;
  logic         vrd_tvalid;
  logic         vrd_tready;
  logic [255:0] s_tdata;
  logic [ 31:0] s_tkeep;
  logic [  1:0] s_tuser;
  logic         s_tlast;
  logic         s_tvalid;
  logic         s_tready;
  logic [255:0] pkt_tdata;
  logic [ 31:0] pkt_tkeep;
  logic [  1:0] pkt_tuser;
  logic         pkt_tlast;
  logic         pkt_tvalid;
  logic         pkt_tready;
  logic [127:0] pvd_tdata;
  logic         pvd_tvalid;
  logic         pvd_tready;
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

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
  // CLOCK AND INPUTS
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  // Data and address inputs stay unknown while their valid or select is low,
  // as the protocols allow.
  initial begin
    rst_n = 1'b0;
    vrd_tvalid = 1'b0;
    s_tvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pkt_tready = 1'b1;
    pvd_tready = 1'b1;
    time_ns = 64'd1000;
    vrd_tdata = 'x;
    s_tdata = 'x;
    s_tkeep = 'x;
    s_tuser = 'x;
    s_tlast = 1'bx;
    paddr = 'x;
    pwrite = 1'bx;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  end

  always @(posedge clk) time_ns <= time_ns + 64'd2;

  // ---------------------------------------------------------------------------
  // SEQUENCE AND CHECKS
  // ---------------------------------------------------------------------------
  // Outputs are sampled a quarter period before each rising edge, so sample 0
  // comes before any edge and tests the asynchronous reset alone.
  int errors = 0;
  int cycle = 0;
  int release_cycle = -1;
  int ready_cycle = -1;
  int first_known[Outputs];
  int start_unknown;

  task automatic check_outputs(input bit in_reset);
    for (int i = 0; i < Outputs; i++) begin
      if ($isunknown(outputs[i])) begin
        errors++;
        if (errors <= 20)
          $error(
              "cycle %0d: %s is %b %s",
              cycle,
              names[i],
              outputs[i],
              in_reset ? "in reset" : "after release"
          );
      end else begin
        if (first_known[i] < 0) first_known[i] = cycle;
        if (in_reset && i < 5 && outputs[i] !== 1'b0) begin
          errors++;
          if (errors <= 20) $error("cycle %0d: %s is high in reset", cycle, names[i]);
        end
      end
    end
  endtask

  initial begin
    foreach (first_known[i]) first_known[i] = -1;
    #(Period / 4);

    // Unknown data outputs show that the run starts from X
    start_unknown = 0;
    foreach (data_outputs[i]) start_unknown += int'($isunknown(data_outputs[i]));
    if (start_unknown == 0) begin
      errors++;
      $error(
          "every data output bit is known before the first edge, so the run did not start from X");
    end

    // Reset
    for (cycle = 0; cycle < ResetCycles; cycle++) begin
      check_outputs(1'b1);
      #(Period);
    end

    // Release in the low phase of the clock, before edge ResetCycles
    rst_n = 1'b1;
    release_cycle = cycle;

    // Table sweep and a margin after it. s_vrd_tready_o waits for the record
    // of a frame as well, so with no traffic only s_pkt_tready_o rises.
    for (; cycle < release_cycle + SweepLimit; cycle++) begin
      check_outputs(1'b0);
      if (ready_cycle < 0 && s_tready === 1'b1) ready_cycle = cycle;
      if (ready_cycle >= 0 && cycle >= ready_cycle + AfterSweep) break;
      #(Period);
    end
    if (ready_cycle < 0) begin
      errors++;
      $error("s_pkt_tready_o did not rise within %0d cycles of release", SweepLimit);
    end

    // Summary
    $display("reset %0d cycles, released before rising edge %0d, checked to cycle %0d",
             ResetCycles, release_cycle, cycle);
    $display("  %0d of %0d data output bits unknown before the first edge", start_unknown,
             $bits(data_outputs));
    for (int i = 0; i < Outputs; i++) begin
      $display("  %s first known at cycle %0d", names[i], first_known[i]);
    end
    $display("  s_pkt_tready_o rose at cycle %0d, %0d cycles after release", ready_cycle,
             ready_cycle - release_cycle);
    if (errors == 0) $display("PASSED");
    else $error("FAILED: %0d errors", errors);
    $finish;
  end

endmodule
