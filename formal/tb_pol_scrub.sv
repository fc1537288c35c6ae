// Random legal ops for the scrubbing harness, so its lemmas also run in simulation.
module tb_pol_scrub;
  import kt_pkg::*;
  import kt_pol_pkg::*;

  localparam int unsigned Sets = 2;  // sets of one sub-table
  localparam int unsigned Ways = 2;
  localparam int unsigned VisitW = $clog2(KP_SUBS * Sets * Ways);
  localparam longint unsigned Span = 64'(1) << (KP_TAT_W - 2);  // op times after the sweep

  typedef logic [KP_TAT_W-1:0] tat_t;

  logic                clk;
  logic                rst_n;
  logic                scrub;
  kp_op_t              op;
  logic [VisitW-1:0]   visit;
  tat_t                tref;
  logic [KP_TOL_W-1:0] max_tol;

  kt_pol_scrub_formal #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_harness (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .scrub_i  (scrub),
    .op_i     (op),
    .visit_i  (visit),
    .tref_i   (tref),
    .max_tol_i(max_tol)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // OP MIX
  // ---------------------------------------------------------------------------
  // Percentages and ranges, redrawn for every mix
  int unsigned scrub_pct;
  int unsigned keyed_pct;
  int unsigned metered_pct;
  int unsigned jump_pct;
  int unsigned advance_max;
  int unsigned inc_max;
  int unsigned tol_max;
  int unsigned mix_left;

  function automatic void new_mix();
    scrub_pct   = $urandom_range(60, 5);
    keyed_pct   = $urandom_range(100, 60);
    metered_pct = $urandom_range(100, 70);
    jump_pct    = ($urandom_range(3, 0) == 0) ? 1 : 0;
    advance_max = ($urandom_range(1, 0) == 0) ? 64 * 40 : 64 * 2000;
    inc_max     = ($urandom_range(1, 0) == 0) ? 64 * 50 : 64 * 400;
    tol_max     = $urandom_range(200, 0);
    mix_left    = $urandom_range(3000, 300);
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  function automatic kp_op_t new_op(tat_t now);
    kp_op_t      o;
    kt_verdict_t v;
    o              = '0;
    v              = '0;
    v.cls          = KT_CLASS_W'($urandom_range(3, 0));
    o.rec.keyed    = chance(keyed_pct);
    o.rec.set[0]   = KP_SET_W'($urandom_range(Sets - 1, 0));
    o.rec.set[1]   = KP_SET_W'($urandom_range(Sets - 1, 0));
    o.rec.tag      = KP_TAG_W'($urandom_range(3, 0));
    o.rec.now      = now;
    o.cls.red_drop = chance(50);
    o.cls.b_pacer  = chance(50);
    o.a.en         = chance(metered_pct);
    o.b.en         = chance(metered_pct);
    o.a.inc        = KP_INC_W'($urandom_range(inc_max, 0));
    o.b.inc        = KP_INC_W'($urandom_range(inc_max, 0));
    o.a.tol        = KP_TOL_W'($urandom_range(tol_max, 0));
    o.b.tol        = KP_TOL_W'($urandom_range(tol_max, 0));
    o.vrd          = KT_VRD_W'(v);
    return o;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // A run is reset (a sweep) before its times reach 2^44
  int unsigned     cycles;
  int unsigned     cycle;
  int unsigned     reset_left;
  longint unsigned elapsed;
  logic [VisitW-1:0] next_visit;

  always @(negedge clk) begin
    if (mix_left == 0) begin
      new_mix();
    end
    mix_left = mix_left - 1;

    if (reset_left != 0 || elapsed > Span - (64'(1) << 41) || $urandom_range(19999, 0) == 0) begin
      reset_left = (reset_left != 0) ? reset_left - 1 : 0;
      rst_n      = 1'b0;
      elapsed    = 0;
    end else begin
      rst_n   = 1'b1;
      elapsed = elapsed + (chance(jump_pct) ? 64'($urandom_range(1 << 30, 0)) * 1024
                                            : 64'($urandom_range(advance_max, 0)));
    end

    scrub   = chance(scrub_pct);
    tref    = tat_t'(elapsed);
    max_tol = KP_TOL_W'(tol_max + (chance(20) ? $urandom_range(1000, 0) : 0));
    visit   = chance(50) ? next_visit : VisitW'($urandom);
    op      = scrub ? kp_op_t'('0) : new_op(tref);
    if (rst_n && scrub) begin
      next_visit = visit + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // EVENTS SEEN
  // ---------------------------------------------------------------------------
  int unsigned seen_packets;
  int unsigned seen_scrub_way;
  int unsigned seen_scrub_met;
  int unsigned seen_shared_full;
  int unsigned seen_sweeps;
  longint unsigned latest;  // largest op time after a sweep

  always @(posedge clk) begin
    if (rst_n) begin
      seen_packets     <= seen_packets + 32'(u_harness.packet);
      seen_scrub_way   <= seen_scrub_way + 32'(u_harness.cover_scrub_way);
      seen_scrub_met   <= seen_scrub_met + 32'(u_harness.cover_scrub_met);
      seen_shared_full <= seen_shared_full + 32'(u_harness.cover_shared_full);
      latest           <= (elapsed > latest) ? elapsed : latest;
    end else begin
      seen_sweeps <= seen_sweeps + 1;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 40000;
    end
    seen_packets     = 0;
    seen_scrub_way   = 0;
    seen_scrub_met   = 0;
    seen_shared_full = 0;
    seen_sweeps      = 0;
    latest           = 0;
    next_visit       = '0;
    elapsed          = 0;
    reset_left       = 2;
    rst_n            = 1'b0;
    new_mix();

    for (cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
    end

    $display("metered packets %0d, ways scrubbed %0d, packets meeting them %0d", seen_packets,
             seen_scrub_way, seen_scrub_met);
    $display("keyed packets on a full set %0d, reset cycles %0d, latest op time 2^%0d", seen_shared_full,
             seen_sweeps, $clog2(latest + 1));
    if (seen_packets == 0 || seen_scrub_way == 0 || seen_scrub_met == 0
        || seen_shared_full == 0) begin
      $fatal(1, "random ops missed an event the lemmas are about");
    end
    $display("tb_pol_scrub: PASS");
    $finish;
  end

endmodule
