// Random legal traffic for the formal harness, so its properties also run in simulation.
module tb_pipe_sva;
  import kt_pkg::*;

  localparam int unsigned Sets = 4;
  localparam int unsigned Ways = 2;
  localparam int unsigned EntSlot = KT_ENT_LAT / KT_SLOT;

  logic                        clk;
  logic                        rst_n;
  logic                        meta_valid;
  kt_meta_t                    meta;
  kt_ent_res_t                 ent_res;
  logic                        vrd_credit;
  logic                        exp_credit;
  logic                        flush;
  logic        [KT_TIME_W-1:0] now;
  logic        [KT_TIME_W-1:0] age_interval;
  logic        [KT_TIME_W-1:0] age_timeout;

  kt_pipe_formal #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .meta_valid_i  (meta_valid),
    .meta_i        (meta),
    .ent_res_i     (ent_res),
    .vrd_credit_i  (vrd_credit),
    .exp_credit_i  (exp_credit),
    .flush_i       (flush),
    .now_i         (now),
    .age_interval_i(age_interval),
    .age_timeout_i (age_timeout)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // TRAFFIC MIX
  // ---------------------------------------------------------------------------
  // Percentages, redrawn every epoch so that backpressure, bursts and scanner
  // activity come and go
  int unsigned meta_pct;
  int unsigned keyed_pct;
  int unsigned vrd_ret_pct;
  int unsigned exp_ret_pct;
  int unsigned flush_pct;
  int unsigned reset_pct;
  int unsigned epoch_left;

  function automatic void new_epoch();
    meta_pct     = $urandom_range(100, 20);
    keyed_pct    = $urandom_range(100, 70);
    vrd_ret_pct  = $urandom_range(100, 5);
    exp_ret_pct  = ($urandom_range(3, 0) == 0) ? 2 : $urandom_range(100, 10);
    flush_pct    = ($urandom_range(1, 0) == 0) ? 2 : 0;
    reset_pct    = ($urandom_range(7, 0) == 0) ? 1 : 0;
    age_interval = ($urandom_range(3, 0) == 0) ? '0 : KT_TIME_W'($urandom_range(60, 1));
    epoch_left   = $urandom_range(3000, 300);

    // Line rate with free outputs, where the scanner gets only its forced slot
    if ($urandom_range(3, 0) == 0) begin
      meta_pct    = 100;
      vrd_ret_pct = 100;
      exp_ret_pct = 100;
    end
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge from the harness state after the rising
  // edge, which keeps every environment rule of the proofs.
  int unsigned cycles;
  int unsigned cycle;
  int unsigned reset_left;

  always @(negedge clk) begin
    if (epoch_left == 0) begin
      new_epoch();
    end
    epoch_left = epoch_left - 1;
    now        = now + KT_TIME_W'($urandom_range(3, 0));

    if (reset_left != 0) begin
      reset_left = reset_left - 1;
      rst_n = 1'b0;
      age_timeout = ($urandom_range(1, 0) == 0) ? KT_TIME_W'($urandom_range(40, 0)) :
          KT_TIME_W'($urandom);
    end else if (chance(reset_pct) && $urandom_range(199, 0) == 0) begin
      reset_left = $urandom_range(3, 1);
    end else begin
      rst_n = 1'b1;
    end

    meta_valid = chance(meta_pct);
    meta = '0;
    meta.seq = u_harness.seq_q;
    meta.keyed = chance(keyed_pct);
    meta.set = KT_SET_W'($urandom_range(Sets - 1, 0));
    meta.tag = KT_TAG_W'($urandom_range(3, 0));
    meta.len = KT_SAMPLE_W'($urandom);
    meta.wexp = KT_WEXP_W'($urandom_range(KT_WEXP_MAX, KT_WEXP_MIN));
    meta.arrival = ($urandom_range(15, 0) == 0) ? KT_TIME_W'($urandom) :
        now - KT_TIME_W'($urandom_range(4, 0));

    ent_res = '0;
    ent_res.valid = u_harness.phase_q == 2'd0 && u_harness.rec_q[EntSlot-1].op == OP_PKT;
    ent_res.value = KT_SAMPLE_W'($urandom);
    ent_res.invalid = chance(20);
    ent_res.low = chance(20);

    vrd_credit = u_harness.vrd_out_q != '0 && chance(vrd_ret_pct);
    exp_credit = u_harness.exp_out_q != '0 && chance(exp_ret_pct);
    flush = chance(flush_pct) && $urandom_range(19, 0) == 0;
  end

  // ---------------------------------------------------------------------------
  // EVENTS SEEN
  // ---------------------------------------------------------------------------
  int unsigned seen_hit_fwd;
  int unsigned seen_victim_fwd;
  int unsigned seen_flush_fwd;
  int unsigned seen_aged;
  int unsigned seen_verdicts;
  int unsigned seen_forced;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_hit_fwd    <= seen_hit_fwd + 32'(u_harness.cover_hit_fwd);
      seen_victim_fwd <= seen_victim_fwd + 32'(u_harness.cover_victim_fwd);
      seen_flush_fwd  <= seen_flush_fwd + 32'(u_harness.cover_flush_fwd);
      seen_aged       <= seen_aged + 32'(u_harness.cover_aged);
      seen_verdicts   <= seen_verdicts + 32'(u_harness.tree.valid);
      seen_forced     <= seen_forced + 32'(u_harness.pkt_wait_q != '0);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    seen_hit_fwd    = 0;
    seen_victim_fwd = 0;
    seen_flush_fwd  = 0;
    seen_aged       = 0;
    seen_verdicts   = 0;
    seen_forced     = 0;
    now             = '0;
    reset_left      = 2;
    rst_n           = 1'b0;
    age_timeout     = 32'd20;
    new_epoch();

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
    end

    $display("verdicts %0d, hit forwarded %0d, victim forwarded %0d, flush forwarded %0d",
             seen_verdicts, seen_hit_fwd, seen_victim_fwd, seen_flush_fwd);
    $display("aged %0d, packet slots lost to the forced scanner slot %0d", seen_aged, seen_forced);
    if (seen_verdicts == 0 || seen_hit_fwd == 0 || seen_victim_fwd == 0 || seen_flush_fwd == 0
        || seen_aged == 0 || seen_forced == 0) begin
      $fatal(1, "random traffic missed an event the properties are about");
    end
    $display("tb_pipe_sva: PASS");
    $finish;
  end

endmodule
