  function automatic diff_t d(tat_t x, tat_t y);
    tat_t r;
    r = x - y;
    return diff_t'($signed(r));
  endfunction

  // d(x, y) > 0, read off the sign bit and zero test of the difference
  function automatic logic above(tat_t x, tat_t y);
    tat_t r;
    r = x - y;
    return !r[KP_TAT_W-1] && r != '0;
  endfunction

  function automatic logic conforms(tat_t tat, tat_t now, logic [KP_TOL_W-1:0] tol);
    return d(tat, now) <= diff_t'({tol, KP_FRAC_W'(0)});
  endfunction

  function automatic logic idle(kp_entry_t e, tat_t now);
    return !above(e.tat_a, now) && !above(e.tat_b, now);
  endfunction

  typedef struct packed {
    logic                use_pair;
    logic [KP_SUB_W-1:0] sub;
    logic [WayW-1:0]     way;
    logic                fresh;
  } choice_t;

  typedef kp_entry_t [Ways-1:0] set_t;
  typedef set_t [KP_SUBS-1:0] cands_t;  // the two candidate sets of an op

  function automatic int unsigned busy_ways(set_t set_e, tat_t now);
    int unsigned n;
    n = 0;
    for (int w = 0; w < Ways; w++) begin
      n = n + 32'(set_e[w].valid && !idle(set_e[w], now));
    end
    return n;
  endfunction

  // A busy way with the tag in either set, sub-table 0 first. Else the set
  // with fewer busy ways, sub-table 0 on a tie, at its idle way with the tag,
  // else its lowest invalid way, else its lowest idle way. Else the pair.
  function automatic choice_t choose(cands_t sets_e, kp_entry_t pair_e, kp_op_t op);
    choice_t     c;
    logic        found;
    int unsigned busy0, busy1;
    logic [KP_SUB_W-1:0] t;
    c     = '0;
    found = 1'b0;
    if (op.rec.keyed) begin
      for (int s = 0; s < KP_SUBS; s++) begin
        for (int w = 0; w < Ways; w++) begin
          if (!found && sets_e[s][w].valid && sets_e[s][w].tag == op.rec.tag
              && !idle(sets_e[s][w], op.rec.now)) begin
            c.sub = KP_SUB_W'(s);
            c.way = WayW'(w);
            found = 1'b1;
          end
        end
      end
      busy0 = busy_ways(sets_e[0], op.rec.now);
      busy1 = busy_ways(sets_e[1], op.rec.now);
      t     = KP_SUB_W'(busy1 < busy0);
      for (int w = 0; w < Ways; w++) begin
        if (!found && sets_e[t][w].valid && sets_e[t][w].tag == op.rec.tag) begin
          c.sub   = t;
          c.way   = WayW'(w);
          c.fresh = 1'b1;
          found   = 1'b1;
        end
      end
      for (int w = 0; w < Ways; w++) begin
        if (!found && !sets_e[t][w].valid) begin
          c.sub   = t;
          c.way   = WayW'(w);
          c.fresh = 1'b1;
          found   = 1'b1;
        end
      end
      for (int w = 0; w < Ways; w++) begin
        if (!found && idle(sets_e[t][w], op.rec.now)) begin
          c.sub   = t;
          c.way   = WayW'(w);
          c.fresh = 1'b1;
          found   = 1'b1;
        end
      end
    end
    if (!found) begin
      c.use_pair = 1'b1;
      c.fresh    = !pair_e.valid;
    end
    return c;
  endfunction

  typedef struct packed {
    logic                  shared;
    kp_result_t            result;
    logic [KP_DELAY_W-1:0] delay;
  } outcome_t;

  typedef struct packed {
    outcome_t out;
    tat_t     tat_a;
    tat_t     tat_b;
  } metered_t;

  function automatic metered_t meter(tat_t ta, tat_t tb, kp_op_t op);
    metered_t m;
    tat_t     now;
    logic a, b_police, b_pace;
    logic conf_a, conf_b;
    logic red, yellow;
    logic drop_red, drop_pace;

    now      = op.rec.now;
    a        = op.a.en;
    b_police = op.b.en && !op.cls.b_pacer;
    b_pace   = op.b.en && op.cls.b_pacer;
    conf_a   = conforms(ta, now, op.a.tol);
    conf_b   = conforms(tb, now, op.b.tol);

    // Colour
    red    = 1'b0;
    yellow = 1'b0;
    if (a && b_police) begin
      red    = !conf_b;
      yellow = conf_b && !conf_a;
    end else if (a) begin
      red = !conf_a;
    end else if (b_police) begin
      red = !conf_b;
    end
    drop_red = red && op.cls.red_drop;

    // Pacer. R = max(TAT_B, now) lies above now by d(TAT_B, now) when TAT_B
    // is above now and by zero otherwise, so R overflows the horizon exactly
    // when TAT_B does not conform to it.
    m         = '0;
    m.tat_a   = above(ta, now) ? ta : now;
    m.tat_b   = above(tb, now) ? tb : now;
    drop_pace = 1'b0;
    if (b_pace && !drop_red) begin
      if (!conf_b) begin
        drop_pace = 1'b1;
      end else begin
        m.out.delay = above(tb, now) ? KP_DELAY_W'((tb - now) >> KP_FRAC_W) : '0;
        m.tat_b     = above(tb, now) ? tb + tat_t'(op.b.inc) : now + tat_t'(op.b.inc);
      end
    end

    // Policers, max(TAT, now) + inc
    if (!drop_red && !drop_pace && !red) begin
      if (a && !yellow) begin
        m.tat_a = above(ta, now) ? ta + tat_t'(op.a.inc) : now + tat_t'(op.a.inc);
      end
      if (b_police) begin
        m.tat_b = above(tb, now) ? tb + tat_t'(op.b.inc) : now + tat_t'(op.b.inc);
      end
    end

    m.out.result.colour    = red ? KP_RED : (yellow ? KP_YELLOW : KP_GREEN);
    m.out.result.drop      = drop_red || drop_pace;
    m.out.result.cause     = drop_red ? KP_DROP_RED : (drop_pace ? KP_DROP_PACE : KP_DROP_NONE);
    m.out.result.a_applied = a;
    m.out.result.b_applied = op.b.en;
    m.out.result.pacer     = b_pace;
    return m;
  endfunction

  function automatic logic [ClassW-1:0] pair_of(kp_op_t op);
    kt_verdict_t v;
    v = kt_verdict_t'(op.vrd);
    return v.cls[ClassW-1:0];
  endfunction

  function automatic logic metered(kp_op_t op);
    return op.a.en || op.b.en;
  endfunction

  function automatic logic same(kp_entry_t x, kp_entry_t y);
    return x.valid == y.valid && (!x.valid || (x.tag == y.tag && x.tat_a == y.tat_a
                                               && x.tat_b == y.tat_b));
  endfunction

  function automatic metered_t apply(kp_entry_t ctx, logic fresh, kp_op_t op);
    if (fresh) begin
      return meter(op.rec.now, op.rec.now, op);
    end
    return meter(ctx.tat_a, ctx.tat_b, op);
  endfunction

  function automatic kp_entry_t written(metered_t m, logic [KP_TAG_W-1:0] tag);
    kp_entry_t e;
    e.valid = 1'b1;
    e.tag   = tag;
    e.tat_a = m.tat_a;
    e.tat_b = m.tat_b;
    return e;
  endfunction

  // Scrub visit q = Ways * (Sets * sub-table + set) + way, with shared pair q mod 16
  function automatic logic visits_way(int unsigned visit, int unsigned sub, int unsigned set,
                                      int unsigned way);
    return visit == (sub * Sets + set) * Ways + way;
  endfunction

  function automatic logic visits_pair(int unsigned visit, int unsigned pair);
    return visit % KP_CLASSES == pair;
  endfunction

  function automatic tat_t visit_limit(tat_t tref, logic [KP_TOL_W-1:0] max_tol);
    return tref - tat_t'({max_tol, KP_FRAC_W'(0)});
  endfunction

  // A visit invalidates a valid context whose TATs are both at or below its limit
  function automatic logic cleared(kp_entry_t e, tat_t limit);
    return e.valid && idle(e, limit);
  endfunction
