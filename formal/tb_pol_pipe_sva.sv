// Random legal traffic for the policer pipe harness, so its properties also run in simulation.
module tb_pol_pipe_sva;
  import kt_pkg::*;
  import kt_pol_pkg::*;

  localparam int unsigned Sets = 2;  // sets of one sub-table
  localparam int unsigned Ways = 2;
  localparam int unsigned Depth = 8;  // packets accepted and not yet issued

  typedef logic [KP_TAT_W-1:0] tat_t;

  logic                clk;
  logic                rst_n;
  logic         [63:0] time_ns;
  logic                op_valid;
  kp_op_t              op;
  logic                held_valid;
  tat_t                held_now;
  logic                oldest_valid;
  tat_t                oldest_now;
  logic                join_empty;
  logic [KP_TOL_W-1:0] max_tol;
  logic                out_credit;

  kt_pol_pipe_formal #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_harness (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .time_ns_i     (time_ns),
    .op_valid_i    (op_valid),
    .op_i          (op),
    .held_valid_i  (held_valid),
    .held_now_i    (held_now),
    .oldest_valid_i(oldest_valid),
    .oldest_now_i  (oldest_now),
    .join_empty_i  (join_empty),
    .max_tol_i     (max_tol),
    .out_credit_i  (out_credit)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // TRAFFIC MIX
  // ---------------------------------------------------------------------------
  // Percentages, redrawn every epoch, so that line rate, idle stretches,
  // tight and loose profiles, and time steps come and go
  int unsigned arrive_pct;
  int unsigned credit_pct;
  int unsigned keyed_pct;
  int unsigned metered_pct;
  int unsigned step_pct;
  int unsigned reset_pct;
  int unsigned advance_max;
  int unsigned inc_max;
  int unsigned tol_max;
  int unsigned epoch_left;

  function automatic void new_epoch();
    arrive_pct  = $urandom_range(100, 10);
    credit_pct  = ($urandom_range(3, 0) == 0) ? 30 : 100;
    keyed_pct   = $urandom_range(100, 60);
    metered_pct = $urandom_range(100, 70);
    step_pct    = ($urandom_range(3, 0) == 0) ? 1 : 0;
    reset_pct   = ($urandom_range(7, 0) == 0) ? 1 : 0;
    advance_max = ($urandom_range(3, 0) == 0) ? 2000 : 40;
    inc_max     = ($urandom_range(3, 0) == 0) ? 64 * 4000 : (($urandom_range(1, 0) == 0) ? 64 * 50
                                                                                     : 64 * 400);
    tol_max     = $urandom_range(200, 0);
    epoch_left  = $urandom_range(3000, 300);
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // PACKETS WAITING FOR THE PIPE
  // ---------------------------------------------------------------------------
  // The head is the op at issue. The first-beat times of the queue are
  // in order and no later than time_ns, which keeps the t_ref rule.
  kp_op_t      queue [$];
  int unsigned seq;

  function automatic kp_op_t new_op(tat_t now);
    kp_op_t      o;
    kt_verdict_t v;
    o               = '0;
    v               = '0;
    v.cls           = KT_CLASS_W'($urandom_range(3, 0));
    v.flow          = KT_FLOW_W'($urandom);
    o.rec.keyed     = chance(keyed_pct);
    o.rec.set[0]    = KP_SET_W'($urandom_range(Sets - 1, 0));
    o.rec.set[1]    = KP_SET_W'($urandom_range(Sets - 1, 0));
    o.rec.tag       = KP_TAG_W'($urandom_range(3, 0));
    o.rec.len       = KP_LEN_W'($urandom);
    o.rec.len_sat   = chance(5);
    o.rec.now       = now;
    o.cls.red_drop  = chance(50);
    o.cls.b_pacer   = chance(50);
    o.a.en          = chance(metered_pct);
    o.b.en          = chance(metered_pct);
    o.a.inc         = KP_INC_W'($urandom_range(inc_max, 0));
    o.b.inc         = KP_INC_W'($urandom_range(inc_max, 0));
    o.a.tol         = KP_TOL_W'($urandom_range(tol_max, 0));
    o.b.tol         = KP_TOL_W'($urandom_range(tol_max, 0));
    o.vrd           = KT_VRD_W'(v);
    return o;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge, from the harness state after the
  // rising edge.
  int unsigned cycles;
  int unsigned cycle;
  int unsigned reset_left;
  logic        step_wait;  // no first beat from a step until its sweep
  kt_verdict_t head_vrd;

  always @(negedge clk) begin
    if (epoch_left == 0) begin
      new_epoch();
    end
    epoch_left = epoch_left - 1;

    if (reset_left != 0) begin
      reset_left = reset_left - 1;
      rst_n      = 1'b0;
      queue.delete();
      seq = 0;
    end else if (chance(reset_pct) && $urandom_range(199, 0) == 0) begin
      reset_left = $urandom_range(3, 1);
    end else begin
      rst_n = 1'b1;
    end

    // Issued head leaves, and its sequence number moves on
    if (rst_n && u_harness.was_ready_q && queue.size() != 0) begin
      void'(queue.pop_front());
      seq++;
    end

    // Time, with a rare step backwards or far forwards while packets wait.
    // First beats stop from the step until the sweep that follows it.
    if (u_harness.sweep || !rst_n) begin
      step_wait = 1'b0;
    end
    if (chance(step_pct) && $urandom_range(49, 0) == 0 && queue.size() != 0
        && !u_harness.hold_first && !step_wait) begin
      time_ns   = ($urandom_range(1, 0) == 0) ? time_ns - 64'($urandom_range(100000, 1))
                                              : time_ns + (64'(1) << 30);
      step_wait = 1'b1;
    end else begin
      time_ns = time_ns + 64'($urandom_range(advance_max, 0));
      if (rst_n && !u_harness.hold_first && !step_wait && queue.size() < Depth
          && chance(arrive_pct)) begin
        queue.push_back(new_op({time_ns[KP_TAT_INT_W-1:0], KP_FRAC_W'(0)}));
      end
    end

    op_valid = rst_n && !u_harness.sweep && queue.size() != 0;
    op       = '0;
    if (op_valid) begin
      op           = queue[0];
      head_vrd     = kt_verdict_t'(op.vrd);
      head_vrd.seq = KT_SEQ_W'(seq);
      op.vrd       = KT_VRD_W'(head_vrd);
    end
    held_valid   = op_valid;
    held_now     = op_valid ? op.rec.now : '0;
    oldest_valid = queue.size() > 1;
    oldest_now   = oldest_valid ? queue[1].rec.now : '0;
    join_empty   = queue.size() <= 1;
    out_credit   = chance(credit_pct);
    max_tol      = ($urandom_range(3, 0) == 0) ? KP_TOL_W'($urandom_range(tol_max, 0))
                                               : KP_TOL_W'(tol_max);
  end

  // ---------------------------------------------------------------------------
  // EVENTS SEEN
  // ---------------------------------------------------------------------------
  int unsigned seen_results;
  int unsigned seen_hit_bypassed;
  int unsigned seen_shared_full;
  int unsigned seen_scrub_way;
  int unsigned seen_pace_drop;
  int unsigned seen_forced;
  int unsigned seen_steps;
  int unsigned seen_scrub_met;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_results      <= seen_results + 32'(u_harness.out_push);
      seen_hit_bypassed <= seen_hit_bypassed + 32'(u_harness.cover_hit_bypassed);
      seen_shared_full  <= seen_shared_full + 32'(u_harness.cover_shared_full);
      seen_scrub_way    <= seen_scrub_way + 32'(u_harness.cover_scrub_way);
      seen_pace_drop    <= seen_pace_drop + 32'(u_harness.cover_pace_drop);
      seen_forced       <= seen_forced + 32'(u_harness.dut.scrub_forced && u_harness.scrub_issue);
      seen_steps        <= seen_steps + 32'(u_harness.evt.time_step);
      seen_scrub_met    <= seen_scrub_met + 32'(u_harness.cover_scrub_met);
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    seen_results      = 0;
    seen_hit_bypassed = 0;
    seen_shared_full  = 0;
    seen_scrub_way    = 0;
    seen_pace_drop    = 0;
    seen_forced       = 0;
    seen_steps        = 0;
    seen_scrub_met    = 0;
    seq               = 0;
    step_wait         = 1'b0;
    time_ns           = 64'd1000;
    reset_left        = 2;
    rst_n             = 1'b0;
    new_epoch();

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
    end

    $display("results %0d, hits bypassed %0d, shared on a full set %0d", seen_results,
             seen_hit_bypassed, seen_shared_full);
    $display("ways scrubbed %0d, packets meeting them %0d, pace overflows %0d", seen_scrub_way,
             seen_scrub_met, seen_pace_drop);
    $display("forced scrub slots %0d, time steps %0d", seen_forced, seen_steps);
    if (seen_results == 0 || seen_hit_bypassed == 0 || seen_shared_full == 0
        || seen_scrub_way == 0 || seen_scrub_met == 0 || seen_pace_drop == 0
        || seen_forced == 0) begin
      $fatal(1, "random traffic missed an event the properties are about");
    end
    $display("tb_pol_pipe_sva: PASS");
    $finish;
  end

endmodule
