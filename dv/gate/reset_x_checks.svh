  // ---------------------------------------------------------------------------
  // CLOCK
  // ---------------------------------------------------------------------------
  localparam realtime Period = 2.083ns;
  localparam int ResetCycles = 6;
  localparam int AfterSweep = 64;

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  always @(posedge clk) time_ns <= time_ns + 64'd2;

  // ---------------------------------------------------------------------------
  // SEQUENCE AND CHECKS
  // ---------------------------------------------------------------------------
  // Outputs are sampled a quarter period before each rising edge, so sample 0
  // comes before any edge and tests the asynchronous reset alone. Every output
  // but the last (pslverr_o) must also be low in reset.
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
        if (in_reset && i < Outputs - 1 && outputs[i] !== 1'b0) begin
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

    // Table sweep and a margin after it
    for (; cycle < release_cycle + SweepLimit; cycle++) begin
      check_outputs(1'b0);
      if (ready_cycle < 0 && outputs[ReadyOutput] === 1'b1) ready_cycle = cycle;
      if (ready_cycle >= 0 && cycle >= ready_cycle + AfterSweep) break;
      #(Period);
    end
    if (ready_cycle < 0) begin
      errors++;
      $error("%s did not rise within %0d cycles of release", names[ReadyOutput], SweepLimit);
    end

    // Summary
    $display("reset %0d cycles, released before rising edge %0d, checked to cycle %0d",
             ResetCycles, release_cycle, cycle);
    $display("  %0d of %0d data output bits unknown before the first edge", start_unknown,
             $bits(data_outputs));
    for (int i = 0; i < Outputs; i++) begin
      $display("  %s first known at cycle %0d", names[i], first_known[i]);
    end
    $display("  %s rose at cycle %0d, %0d cycles after release", names[ReadyOutput], ready_cycle,
             ready_cycle - release_cycle);
    if (errors == 0) $display("PASSED");
    else $error("FAILED: %0d errors", errors);
    $finish;
  end
