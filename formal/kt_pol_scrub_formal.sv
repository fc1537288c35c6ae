// Serial metering rules with and without scrub visits, one op a cycle.
`include "kt_assert.svh"

module kt_pol_scrub_formal
  import kt_pkg::*;
  import kt_pol_pkg::*;
#(
  parameter  int unsigned Sets   = 2,  // sets of one sub-table
  parameter  int unsigned Ways   = 2,
  parameter  int unsigned TagW   = 2,  // tag bits that vary, so flows collide
  parameter  int unsigned ClassW = 2,  // class bits that vary, so packets share pairs
  localparam int unsigned SetW   = $clog2(Sets),
  localparam int unsigned WayW   = $clog2(Ways),
  localparam int unsigned Subs   = KP_SUBS,
  localparam int unsigned VisitW = $clog2(Subs * Sets * Ways),
  localparam int unsigned Pairs  = 1 << ClassW
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                scrub_i,    // the op is a scrub visit, else a packet
  input kp_op_t              op_i,
  input logic [  VisitW-1:0] visit_i,
  input logic [KP_TAT_W-1:0] tref_i,
  input logic [KP_TOL_W-1:0] max_tol_i
);

  localparam int unsigned SpanLog2 = KP_TAT_W - 2;  // op times after the sweep, TAT units
  localparam int unsigned ReachLog2 = KP_RANGE_LOG2 + KP_FRAC_W + 1;  // TATs above an op time

  typedef logic [KP_TAT_W-1:0] tat_t;
  typedef logic signed [KP_TAT_W:0] diff_t;

  `include "kt_pol_rules.svh"

  // ---------------------------------------------------------------------------
  // FLOOR
  // ---------------------------------------------------------------------------
  // Reset stands for the sweep, at time 0. The rules only compare and add
  // times modulo 2^46, so a sweep at any other time shifts every TAT alike.
  tat_t floor_q;  // time of the last op
  tat_t op_time;

  assign op_time = scrub_i ? tref_i : op_i.rec.now;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      floor_q <= '0;
    end else begin
      floor_q <= op_time;
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  kt_verdict_t op_vrd;
  logic        env_op_ok;
  logic        env_time_ok;

  assign op_vrd = kt_verdict_t'(op_i.vrd);

  assign env_op_ok = scrub_i || (op_vrd.cls[KT_CLASS_W-1:ClassW] == '0
                                 && op_i.rec.set[0][KP_SET_W-1:SetW] == '0
                                 && op_i.rec.set[1][KP_SET_W-1:SetW] == '0
                                 && op_i.rec.tag[KP_TAG_W-1:TagW] == '0
                                 && !op_i.a.inc[KP_INC_W-1] && !op_i.b.inc[KP_INC_W-1]);

  // Op times never fall, and stay within 2^44 TAT units (2^38 ns) of the sweep
  assign env_time_ok = op_time >= floor_q && op_time < (tat_t'(1) << SpanLog2);

`ifdef KT_FORMAL
`ifdef KT_SCRUB_STEP
  always_comb begin
    assume (rst_ni);
    assume (env_op_ok);
    assume (env_time_ok);
  end
`else
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (env_op_ok);
    assume (env_time_ok);
  end
`endif
`else
  `KT_ASSERT_ALWAYS(env_op, env_op_ok)
  `KT_ASSERT_ALWAYS(env_time, env_time_ok)
`endif

  // ---------------------------------------------------------------------------
  // SHADOWS
  // ---------------------------------------------------------------------------
  // Both take every packet by the same rules. Only the scrubbed one takes
  // the scrub visits.
  typedef kp_entry_t [Subs-1:0][Sets-1:0][Ways-1:0] table_t;

  table_t sc_q, sc_d, un_q, un_d;
  kp_entry_t [Pairs-1:0] sc_pair_q, sc_pair_d, un_pair_q, un_pair_d;
  logic      [Subs-1:0][SetW-1:0] op_sets;
  logic      [ClassW-1:0] op_pair;
  logic                  packet;
  tat_t                  limit;
  choice_t               sc_choice, un_choice;
  metered_t              sc_met, un_met;
  outcome_t              sc_out, un_out;
  logic [Subs-1:0][Sets-1:0][Ways-1:0] way_cleared;
  logic [Pairs-1:0]      pair_cleared;

  assign op_sets = {op_i.rec.set[1][SetW-1:0], op_i.rec.set[0][SetW-1:0]};

  function automatic cands_t cands_of(table_t tbl);
    cands_t c;
    for (int t = 0; t < Subs; t++) begin
      c[t] = tbl[t][op_sets[t]];
    end
    return c;
  endfunction
  assign op_pair = pair_of(op_i);
  assign packet  = !scrub_i && metered(op_i);
  assign limit   = visit_limit(tref_i, max_tol_i);

  always_comb begin
    sc_d      = sc_q;
    sc_pair_d = sc_pair_q;
    un_d      = un_q;
    un_pair_d = un_pair_q;
    sc_choice = choose(cands_of(sc_q), sc_pair_q[op_pair], op_i);
    un_choice = choose(cands_of(un_q), un_pair_q[op_pair], op_i);
    sc_met    = apply(sc_choice.use_pair ? sc_pair_q[op_pair]
                                         : sc_q[sc_choice.sub][op_sets[sc_choice.sub]][sc_choice.way],
                      sc_choice.fresh, op_i);
    un_met    = apply(un_choice.use_pair ? un_pair_q[op_pair]
                                         : un_q[un_choice.sub][op_sets[un_choice.sub]][un_choice.way],
                      un_choice.fresh, op_i);
    sc_out    = '0;
    un_out    = '0;

    if (packet) begin
      sc_out        = sc_met.out;
      sc_out.shared = sc_choice.use_pair;
      un_out        = un_met.out;
      un_out.shared = un_choice.use_pair;
      if (sc_choice.use_pair) begin
        sc_pair_d[op_pair] = written(sc_met, '0);
      end else begin
        sc_d[sc_choice.sub][op_sets[sc_choice.sub]][sc_choice.way] = written(sc_met, op_i.rec.tag);
      end
      if (un_choice.use_pair) begin
        un_pair_d[op_pair] = written(un_met, '0);
      end else begin
        un_d[un_choice.sub][op_sets[un_choice.sub]][un_choice.way] = written(un_met, op_i.rec.tag);
      end
    end

    for (int t = 0; t < Subs; t++) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          way_cleared[t][s][w] = scrub_i && visits_way(32'(visit_i), t, s, w)
                                 && cleared(sc_q[t][s][w], limit);
          if (way_cleared[t][s][w]) begin
            sc_d[t][s][w].valid = 1'b0;
          end
        end
      end
    end
    for (int p = 0; p < Pairs; p++) begin
      pair_cleared[p] = scrub_i && visits_pair(32'(visit_i), p) && cleared(sc_pair_q[p], limit);
      if (pair_cleared[p]) begin
        sc_pair_d[p].valid = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sc_q      <= '0;
      sc_pair_q <= '0;
      un_q      <= '0;
      un_pair_q <= '0;
    end else begin
      sc_q      <= sc_d;
      sc_pair_q <= sc_pair_d;
      un_q      <= un_d;
      un_pair_q <= un_pair_d;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY 3: SCRUBBING IS INVISIBLE
  // ---------------------------------------------------------------------------
  `KT_ASSERT_ALWAYS(outcome_equal, sc_out == un_out)

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // A context is live when a TAT lies above the floor. The live contexts of
  // a set are the same in both shadows, though not always in the same ways.
  // Times stay below 2^45, so the plain comparison orders them.
  function automatic logic live(kp_entry_t e, tat_t base);
    return e.valid && (e.tat_a > base || e.tat_b > base);
  endfunction

  function automatic logic twin(kp_entry_t x, kp_entry_t y, tat_t base);
    return live(y, base) && x.tag == y.tag && x.tat_a == y.tat_a && x.tat_b == y.tat_b;
  endfunction

  function automatic logic matched(kp_entry_t e, kp_entry_t [Ways-1:0] other, tat_t base);
    logic found;
    found = !live(e, base);
    for (int w = 0; w < Ways; w++) begin
      found = found || twin(e, other[w], base);
    end
    return found;
  endfunction

  function automatic int unsigned live_count(kp_entry_t [Ways-1:0] set_e, tat_t base);
    int unsigned n;
    n = 0;
    for (int w = 0; w < Ways; w++) begin
      n = n + 32'(live(set_e[w], base));
    end
    return n;
  endfunction

  function automatic logic unique_tags(kp_entry_t [Ways-1:0] set_e);
    logic ok;
    ok = 1'b1;
    for (int a = 0; a < Ways; a++) begin
      for (int b = a + 1; b < Ways; b++) begin
        ok = ok && !(set_e[a].valid && set_e[b].valid && set_e[a].tag == set_e[b].tag);
      end
    end
    return ok;
  endfunction

  function automatic logic set_alike(kp_entry_t [Ways-1:0] sc, kp_entry_t [Ways-1:0] un,
                                     tat_t base);
    logic ok;
    ok = unique_tags(sc) && unique_tags(un) && live_count(sc, base) == live_count(un, base);
    for (int w = 0; w < Ways; w++) begin
      ok = ok && matched(sc[w], un, base) && matched(un[w], sc, base);
    end
    return ok;
  endfunction

  function automatic logic pair_alike(kp_entry_t sc, kp_entry_t un, tat_t base);
    return live(sc, base) == live(un, base)
           && (!live(sc, base) || (sc.tat_a == un.tat_a && sc.tat_b == un.tat_b));
  endfunction

  // A TAT lies less than 2^39 above the op that wrote it
  function automatic logic in_range(kp_entry_t e);
    tat_t top;
    top = (tat_t'(1) << SpanLog2) + (tat_t'(1) << ReachLog2);
    return !e.valid || (e.tat_a < top && e.tat_b < top);
  endfunction

  function automatic logic all_in_range(table_t sc, table_t un,
                                        kp_entry_t [Pairs-1:0] sc_pair,
                                        kp_entry_t [Pairs-1:0] un_pair, tat_t base);
    logic ok;
    ok = base < (tat_t'(1) << SpanLog2);
    for (int t = 0; t < Subs; t++) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          ok = ok && in_range(sc[t][s][w]) && in_range(un[t][s][w]);
        end
      end
    end
    for (int p = 0; p < Pairs; p++) begin
      ok = ok && in_range(sc_pair[p]) && in_range(un_pair[p]);
    end
    return ok;
  endfunction

  logic [Subs*Sets-1:0] set_ok;  // set s of sub-table t at t * Sets + s
  logic [Pairs-1:0] pair_ok;
  logic             range_ok;

  always_comb begin
    for (int t = 0; t < Subs; t++) begin
      for (int s = 0; s < Sets; s++) begin
        set_ok[t*Sets+s] = set_alike(sc_q[t][s], un_q[t][s], floor_q);
      end
    end
    for (int p = 0; p < Pairs; p++) begin
      pair_ok[p] = pair_alike(sc_pair_q[p], un_pair_q[p], floor_q);
    end
    range_ok = all_in_range(sc_q, un_q, sc_pair_q, un_pair_q, floor_q);
  end

  `KT_ASSERT_ALWAYS(h_live_sets, &set_ok)
  `KT_ASSERT_ALWAYS(h_live_pairs, &pair_ok)
  `KT_ASSERT_ALWAYS(h_range, range_ok)

`ifdef KT_SCRUB_STEP
  // Induction step taken by hand. From any state that meets the lemmas, one
  // op of the environment gives equal outcomes and a state that meets each
  // lemma again. Each step task keeps one group of assertions below and
  // assumes only groups listed before it, so the chain has no cycle.
  typedef logic [KP_TAT_W:0] wide_t;

  kp_entry_t sc_ctx, un_ctx;
  wide_t     margin;
  logic      order_ok;
  logic      limit_ok;
  logic      dead_ok;
  logic      choice_ok;
  logic      mono_ok;

  assign sc_ctx = sc_choice.use_pair ? sc_pair_q[op_pair]
                                     : sc_q[sc_choice.sub][op_sets[sc_choice.sub]][sc_choice.way];
  assign un_ctx = un_choice.use_pair ? un_pair_q[op_pair]
                                     : un_q[un_choice.sub][op_sets[un_choice.sub]][un_choice.way];
  assign margin = wide_t'({max_tol_i, KP_FRAC_W'(0)});

  // Contexts the scrub visit looks at
  kp_entry_t sc_visited, sc_visited_pair;

  assign sc_visited      = sc_q[visit_i[VisitW-1]][visit_i[VisitW-2:WayW]][visit_i[WayW-1:0]];
  assign sc_visited_pair = (32'(visit_i) % KP_CLASSES < Pairs)
                           ? sc_pair_q[ClassW'(32'(visit_i) % KP_CLASSES)] : '0;

  // The rules' modular comparisons with the op time, for the contexts a
  // packet can meet, and with the limit, for the contexts a scrub can clear,
  // agree with plain ones
  function automatic logic ordered(kp_entry_t e);
    return !e.valid || (above(e.tat_a, op_time) == (e.tat_a > op_time)
                        && above(e.tat_b, op_time) == (e.tat_b > op_time));
  endfunction

  function automatic logic limited(kp_entry_t e);
    return !scrub_i || !e.valid
           || (above(e.tat_a, limit) == ({1'b0, e.tat_a} + margin > {1'b0, tref_i})
               && above(e.tat_b, limit) == ({1'b0, e.tat_b} + margin > {1'b0, tref_i}));
  endfunction

  // A context that is not live is idle at the op time
  function automatic logic settled(kp_entry_t e);
    return !e.valid || live(e, floor_q) || idle(e, op_time);
  endfunction

  // A way a packet overwrites while its old context stays live was a hit
  function automatic logic displaced(cands_t sets_e, choice_t c);
    kp_entry_t e;
    e = sets_e[c.sub][c.way];
    return !packet || c.use_pair || !live(e, op_time)
           || (!c.fresh && e.valid && e.tag == op_i.rec.tag);
  endfunction

  // A context met as new starts from the op time
  function automatic logic met_new(kp_entry_t e, logic fresh);
    return fresh || !live(e, floor_q);
  endfunction

  always_comb begin
    order_ok = ordered(sc_pair_q[op_pair]) && ordered(un_pair_q[op_pair]);
    dead_ok  = settled(sc_pair_q[op_pair]) && settled(un_pair_q[op_pair]);
    limit_ok = limited(sc_visited) && limited(sc_visited_pair);
    for (int t = 0; t < Subs; t++) begin
      for (int w = 0; w < Ways; w++) begin
        order_ok = order_ok && ordered(sc_q[t][op_sets[t]][w]) && ordered(un_q[t][op_sets[t]][w]);
        dead_ok  = dead_ok && settled(sc_q[t][op_sets[t]][w]) && settled(un_q[t][op_sets[t]][w]);
      end
    end

    // A cleared context is not live after the visit
    for (int t = 0; t < Subs; t++) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          dead_ok = dead_ok && (!way_cleared[t][s][w] || !live(sc_q[t][s][w], op_time));
        end
      end
    end
    for (int p = 0; p < Pairs; p++) begin
      dead_ok = dead_ok && (!pair_cleared[p] || !live(sc_pair_q[p], op_time));
    end

    // Live after the op means live before it
    mono_ok = 1'b1;
    for (int t = 0; t < Subs; t++) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          mono_ok = mono_ok && (!live(sc_q[t][s][w], op_time) || live(sc_q[t][s][w], floor_q))
                    && (!live(un_q[t][s][w], op_time) || live(un_q[t][s][w], floor_q));
        end
      end
    end
    for (int p = 0; p < Pairs; p++) begin
      mono_ok = mono_ok && (!live(sc_pair_q[p], op_time) || live(sc_pair_q[p], floor_q))
                && (!live(un_pair_q[p], op_time) || live(un_pair_q[p], floor_q));
    end

    // Both meet a new or dead context, or the same live one
    choice_ok = sc_choice.use_pair == un_choice.use_pair
                && (met_new(sc_ctx, sc_choice.fresh)
                    ? met_new(un_ctx, un_choice.fresh)
                    : (!met_new(un_ctx, un_choice.fresh) && sc_ctx.tat_a == un_ctx.tat_a
                       && sc_ctx.tat_b == un_ctx.tat_b));
  end

  always_comb begin
    assume_sets : assume (&set_ok);
    assume_pairs : assume (&pair_ok);
    assume_range : assume (range_ok);
    step_view : assert (set_alike(sc_q[0][op_sets[0]], un_q[0][op_sets[0]], floor_q)
                        && set_alike(sc_q[1][op_sets[1]], un_q[1][op_sets[1]], floor_q)
                        && pair_alike(sc_pair_q[op_pair], un_pair_q[op_pair], floor_q));
    step_order : assert (order_ok);
    step_limit : assert (limit_ok);
    step_dead : assert (dead_ok);
    step_choice : assert (!packet || choice_ok);
    step_mono : assert (mono_ok);
    step_displaced : assert (displaced(cands_of(sc_q), sc_choice)
                             && displaced(cands_of(un_q), un_choice));
    step_meter : assert (!packet || sc_met == un_met);
    step_outcome : assert (sc_out == un_out);
    step_range : assert (all_in_range(sc_d, un_d, sc_pair_d, un_pair_d, op_time));
  end

  for (genvar i = 0; i < Subs * Sets; i++) begin : g_step_set
    always_comb begin
      step_set : assert (set_alike(sc_d[i/Sets][i%Sets], un_d[i/Sets][i%Sets], op_time));
    end
  end

  for (genvar p = 0; p < Pairs; p++) begin : g_step_pair
    always_comb begin
      step_pair : assert (pair_alike(sc_pair_d[p], un_pair_d[p], op_time));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  logic cover_scrub_way;
  logic cover_scrub_met;
  logic cover_shared_full;

  assign cover_scrub_way   = |way_cleared;
  // A packet finds its way cleared where the unscrubbed shadow keeps it idle
  function automatic logic own_in(cands_t cands, int unsigned t);
    logic found;
    found = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      found = found || (cands[t][w].valid && cands[t][w].tag == op_i.rec.tag);
    end
    return found;
  endfunction

  always_comb begin
    cover_scrub_met = 1'b0;
    for (int t = 0; t < Subs; t++) begin
      cover_scrub_met = cover_scrub_met
                        || (packet && op_i.rec.keyed && own_in(cands_of(un_q), t)
                            && !own_in(cands_of(sc_q), t));
    end
  end
  assign cover_shared_full = packet && op_i.rec.keyed && sc_choice.use_pair;

  `KT_COVER(scrub_way, cover_scrub_way)
  `KT_COVER(scrub_met, cover_scrub_met)
  `KT_COVER(shared_full, cover_shared_full)

`ifdef KT_SCRUB_REACH
  // Each reachability task keeps one of these and expects it to fail
  always @(posedge clk_i) begin
    if (rst_ni) begin
      reach_scrub_way : assert (!cover_scrub_way);
      reach_scrub_met : assert (!cover_scrub_met);
      reach_shared_full : assert (!cover_shared_full);
    end
  end
`endif

endmodule
