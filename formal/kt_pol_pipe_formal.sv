// Policer pipe at a small geometry against serial shadows of its contexts.
`include "kt_assert.svh"

module kt_pol_pipe_formal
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
  input logic         [63:0] time_ns_i,
  input logic                op_valid_i,
  input kp_op_t              op_i,
  input logic                held_valid_i,
  input logic [KP_TAT_W-1:0] held_now_i,
  input logic                oldest_valid_i,
  input logic [KP_TAT_W-1:0] oldest_now_i,
  input logic                join_empty_i,
  input logic [KP_TOL_W-1:0] max_tol_i,
  input logic                out_credit_i
);

  localparam int unsigned Stages = 5;  // c1 to c5
  localparam int unsigned MeterStage = 3;  // c4
  localparam int unsigned PushStage = 4;  // c5
  localparam int unsigned WaitMax = 5;  // two phases, a forced scrub slot and two phases
  localparam int unsigned AdvanceLog2 = KP_RANGE_LOG2 + KP_FRAC_W;  // per cycle, TAT units
  localparam int unsigned RunW = $clog2(KP_FORCE_SCRUB + 2);
  localparam int unsigned OwedW = $clog2(KP_OUT_DEPTH + 1);

  typedef logic [KP_TAT_W-1:0] tat_t;
  typedef logic signed [KP_TAT_W:0] diff_t;  // d(x, y) with room for a limit of 2^36

  // ---------------------------------------------------------------------------
  // DESIGN UNDER PROOF
  // ---------------------------------------------------------------------------
  logic                        op_ready;
  logic                        hold_first;
  logic                        hold_rate;
  logic      [Subs-1:0]           tbl_rd;
  logic      [Subs-1:0][SetW-1:0] tbl_rd_sets;
  kp_entry_t [Subs-1:0][Ways-1:0] tbl_rd_entries;
  logic                           tbl_wr;
  logic      [SetW-1:0]           tbl_wr_set;
  logic      [Subs-1:0][Ways-1:0] tbl_wr_ways;
  kp_entry_t [Ways-1:0]           tbl_wr_entries;
  logic                        out_reserve;
  logic                        out_push;
  kp_pvd_t                     out_pvd;
  logic                        init_done;
  logic                        step_busy;
  kp_evt_t                     evt;

  kt_pol_pipe #(
      .Sets(Sets),
      .Ways(Ways)
  ) dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .time_ns_i     (time_ns_i),
    .op_valid_i    (op_valid_i),
    .op_i          (op_i),
    .op_ready_o    (op_ready),
    .held_valid_i  (held_valid_i),
    .held_now_i    (held_now_i),
    .oldest_valid_i(oldest_valid_i),
    .oldest_now_i  (oldest_now_i),
    .join_empty_i  (join_empty_i),
    .max_tol_i     (max_tol_i),
    .hold_first_o  (hold_first),
    .hold_rate_o   (hold_rate),
    .tbl_rd_o      (tbl_rd),
    .tbl_rd_sets_o (tbl_rd_sets),
    .tbl_entries_i (tbl_rd_entries),
    .tbl_wr_o      (tbl_wr),
    .tbl_wr_set_o  (tbl_wr_set),
    .tbl_wr_ways_o (tbl_wr_ways),
    .tbl_entries_o (tbl_wr_entries),
    .out_credit_i  (out_credit_i),
    .out_reserve_o (out_reserve),
    .out_push_o    (out_push),
    .out_pvd_o     (out_pvd),
    .init_done_o   (init_done),
    .step_busy_o   (step_busy),
    .evt_o         (evt)
  );

  kt_pol_table #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_table (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_i        (tbl_rd),
    .rd_sets_i   (tbl_rd_sets),
    .rd_entries_o(tbl_rd_entries),
    .wr_i        (tbl_wr),
    .wr_set_i    (tbl_wr_set),
    .wr_ways_i   (tbl_wr_ways),
    .wr_entries_i(tbl_wr_entries)
  );

  // Table contents, with this cycle's write applied
  typedef kp_entry_t [Subs-1:0][Sets-1:0][Ways-1:0] table_t;

  table_t ram;
  table_t ram_next;

  for (genvar t = 0; t < Subs; t++) begin : g_ram_sub
    for (genvar s = 0; s < Sets; s++) begin : g_ram_set
      for (genvar w = 0; w < Ways; w++) begin : g_ram_way
        assign ram[t][s][w] = kp_entry_t'(u_table.g_sub[t].g_way[w].u_ram.g_flops.mem_q[s]);
        assign ram_next[t][s][w] = (tbl_wr && tbl_wr_set == SetW'(s) && tbl_wr_ways[t][w])
                                   ? tbl_wr_entries[w] : ram[t][s][w];
      end
    end
  end

  // Grants and state seen inside the design
  logic running;
  logic sweep;
  logic scrub_issue;
  logic pkt_issue;

  assign running     = !hold_first;
  assign sweep       = hold_rate;
  assign scrub_issue = dut.scrub_issue;
  assign pkt_issue   = op_ready;

  // ---------------------------------------------------------------------------
  // METERING RULES
  // ---------------------------------------------------------------------------
  `include "kt_pol_rules.svh"

  // ---------------------------------------------------------------------------
  // SLOT PHASE AND OPS IN FLIGHT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic              pkt;
    logic              scrub;
    kp_op_t            op;
    logic [VisitW-1:0] visit;
    tat_t              tref;
    tat_t              limit;  // t_ref less the largest tolerance
  } stage_t;

  logic   [             1:0] phase_q;
  stage_t [      Stages-1:0] stage_q;
  stage_t                    issued;
  logic   [      VisitW-1:0] visit_q;
  tat_t                      tref;
  logic   [    KT_SEQ_W-1:0] seq_q;

  always_comb begin
    if (held_valid_i) begin
      tref = held_now_i;
    end else if (oldest_valid_i) begin
      tref = oldest_now_i;
    end else begin
      tref = {time_ns_i[KP_TAT_INT_W-1:0], KP_FRAC_W'(0)};
    end
  end

  always_comb begin
    issued       = '0;
    issued.pkt   = pkt_issue;
    issued.scrub = scrub_issue;
    issued.op    = op_i;
    issued.visit = visit_q;
    issued.tref  = tref;
    issued.limit = visit_limit(tref, max_tol_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      stage_q <= '0;
      visit_q <= '0;
      seq_q   <= '0;
    end else begin
      phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 2'd1;
      stage_q <= {stage_q[Stages-2:0], issued};
      visit_q <= visit_q + VisitW'(scrub_issue);
      seq_q   <= seq_q + KT_SEQ_W'(pkt_issue);
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Every t_ref candidate bounds the times of later packets from below. A
  // time step breaks the chain, so it is held while the step drains and
  // restarts with the sweep.
  kt_verdict_t op_vrd;
  tat_t        floor_q;
  logic   was_valid_q;
  logic   was_ready_q;
  kp_op_t was_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      was_valid_q <= 1'b0;
      was_ready_q <= 1'b0;
    end else begin
      was_valid_q <= op_valid_i;
      was_ready_q <= op_ready;
    end
  end

  assign op_vrd = kt_verdict_t'(op_i.vrd);

  always_ff @(posedge clk_i) begin
    was_op_q <= op_i;
    if (running || sweep) begin
      floor_q <= tref;
    end
  end

  function automatic logic near(tat_t x, tat_t base);
    diff_t gap;
    gap = d(x, base);
    return gap >= 0 && gap < diff_t'(1) <<< AdvanceLog2;
  endfunction

  logic env_op_ok;
  logic env_held_ok;
  logic env_time_ok;
  logic env_sweep_ok;

  // An op stays at issue unchanged until it issues. It carries the next
  // sequence number, a small tag and class space, and increments of an
  // accepted profile.
  assign env_op_ok = (!was_valid_q || was_ready_q || (op_valid_i && op_i == was_op_q))
                     && (!op_valid_i || (op_vrd.seq == seq_q
                                         && op_vrd.cls[KT_CLASS_W-1:ClassW] == '0
                                         && op_i.rec.set[0][KP_SET_W-1:SetW] == '0
                                         && op_i.rec.set[1][KP_SET_W-1:SetW] == '0
                                         && op_i.rec.tag[KP_TAG_W-1:TagW] == '0
                                         && !op_i.a.inc[KP_INC_W-1] && !op_i.b.inc[KP_INC_W-1]));

  // The op at issue is the one the rate unit holds
  assign env_held_ok = !op_valid_i || (held_valid_i && held_now_i == op_i.rec.now);

  // Every t_ref candidate is at or below the time of each later packet, and
  // time moves forward by less than 2^32 ns a cycle
  assign env_time_ok = sweep || ((!running || near(tref, floor_q))
                                  && (!op_valid_i || near(op_i.rec.now, floor_q)));

  // No op waits at issue during a sweep
  assign env_sweep_ok = !sweep || (!op_valid_i && !held_valid_i);

`ifdef KT_FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (env_op_ok);
    assume (env_held_ok);
    assume (env_time_ok);
    assume (env_sweep_ok);
  end
`else
  `KT_ASSERT_ALWAYS(env_op, env_op_ok)
  `KT_ASSERT_ALWAYS(env_held, env_held_ok)
  `KT_ASSERT_ALWAYS(env_time, env_time_ok)
  `KT_ASSERT_ALWAYS(env_sweep, env_sweep_ok)
`endif

  // ---------------------------------------------------------------------------
  // SERIAL SHADOWS
  // ---------------------------------------------------------------------------
  // Each op is applied whole at its c4, in issue order. The second shadow
  // skips every scrub visit.
  table_t sh_q, sh_d, ns_q, ns_d;
  kp_entry_t [Pairs-1:0] shp_q, shp_d, nsp_q, nsp_d;
  stage_t   at_meter;
  logic [Subs-1:0][SetW-1:0] op_sets;
  logic [ClassW-1:0] op_pair;
  choice_t  sh_choice, ns_choice;
  metered_t sh_met, ns_met;
  outcome_t sh_out, ns_out;
  kp_pvd_t  exp_pvd;

  assign at_meter = stage_q[MeterStage];
  assign op_sets  = {at_meter.op.rec.set[1][SetW-1:0], at_meter.op.rec.set[0][SetW-1:0]};

  // The two candidate sets of an op in one table
  function automatic cands_t cands_of(table_t tbl, logic [Subs-1:0][SetW-1:0] sets);
    cands_t c;
    for (int t = 0; t < Subs; t++) begin
      c[t] = tbl[t][sets[t]];
    end
    return c;
  endfunction
  assign op_pair  = pair_of(at_meter.op);

  always_comb begin
    sh_d      = sh_q;
    shp_d     = shp_q;
    ns_d      = ns_q;
    nsp_d     = nsp_q;
    sh_choice = choose(cands_of(sh_q, op_sets), shp_q[op_pair], at_meter.op);
    ns_choice = choose(cands_of(ns_q, op_sets), nsp_q[op_pair], at_meter.op);
    sh_met    = apply(sh_choice.use_pair ? shp_q[op_pair]
                                         : sh_q[sh_choice.sub][op_sets[sh_choice.sub]][sh_choice.way],
                      sh_choice.fresh, at_meter.op);
    ns_met    = apply(ns_choice.use_pair ? nsp_q[op_pair]
                                         : ns_q[ns_choice.sub][op_sets[ns_choice.sub]][ns_choice.way],
                      ns_choice.fresh, at_meter.op);
    sh_out    = '0;
    ns_out    = '0;

    if (at_meter.pkt && metered(at_meter.op)) begin
      sh_out        = sh_met.out;
      sh_out.shared = sh_choice.use_pair;
      ns_out        = ns_met.out;
      ns_out.shared = ns_choice.use_pair;
      if (sh_choice.use_pair) begin
        shp_d[op_pair] = written(sh_met, '0);
      end else begin
        sh_d[sh_choice.sub][op_sets[sh_choice.sub]][sh_choice.way] = written(
            sh_met, at_meter.op.rec.tag);
      end
      if (ns_choice.use_pair) begin
        nsp_d[op_pair] = written(ns_met, '0);
      end else begin
        ns_d[ns_choice.sub][op_sets[ns_choice.sub]][ns_choice.way] = written(
            ns_met, at_meter.op.rec.tag);
      end
    end

    if (at_meter.scrub) begin
      for (int t = 0; t < Subs; t++) begin
        for (int s = 0; s < Sets; s++) begin
          for (int w = 0; w < Ways; w++) begin
            if (visits_way(32'(at_meter.visit), t, s, w)
                && cleared(sh_q[t][s][w], at_meter.limit)) begin
              sh_d[t][s][w].valid = 1'b0;
            end
          end
        end
      end
      for (int p = 0; p < Pairs; p++) begin
        if (visits_pair(32'(at_meter.visit), p) && cleared(shp_q[p], at_meter.limit)) begin
          shp_d[p].valid = 1'b0;
        end
      end
    end

    if (sweep) begin
      for (int t = 0; t < Subs; t++) begin
        for (int s = 0; s < Sets; s++) begin
          for (int w = 0; w < Ways; w++) begin
            sh_d[t][s][w].valid = 1'b0;
            ns_d[t][s][w].valid = 1'b0;
          end
        end
      end
      for (int p = 0; p < Pairs; p++) begin
        shp_d[p].valid = 1'b0;
        nsp_d[p].valid = 1'b0;
      end
    end
  end

  always_comb begin
    exp_pvd           = '0;
    exp_pvd.vrd       = at_meter.op.vrd;
    exp_pvd.len       = at_meter.op.rec.len;
    exp_pvd.len_sat   = at_meter.op.rec.len_sat;
    exp_pvd.not_keyed = !at_meter.op.rec.keyed;
    exp_pvd.shared    = sh_out.shared;
    exp_pvd.result    = sh_out.result;
    exp_pvd.delay     = sh_out.delay;
  end

  kp_pvd_t  exp_pvd_q;
  outcome_t ns_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_q  <= '0;
      shp_q <= '0;
      ns_q  <= '0;
      nsp_q <= '0;
    end else begin
      sh_q  <= sh_d;
      shp_q <= shp_d;
      ns_q  <= ns_d;
      nsp_q <= nsp_d;
    end
  end

  always_ff @(posedge clk_i) begin
    exp_pvd_q <= exp_pvd;
    ns_out_q  <= ns_out;
  end

  // ---------------------------------------------------------------------------
  // PROPERTY 1: SERIAL METERING
  // ---------------------------------------------------------------------------
  // The extended verdict of every packet is the serial one, and so are the
  // table and the shared pairs outside the sweep.
  logic     [Subs-1:0][Sets-1:0][Ways-1:0] way_ok;
  logic     [KP_CLASSES-1:0]     pair_ok;
  stage_t                        at_push;
  logic                          push_due;
  kp_pvd_t                       out_seen;
  kp_entry_t [KP_CLASSES-1:0]    dut_pairs;

  assign at_push  = stage_q[PushStage];
  assign push_due = at_push.pkt;
  assign out_seen = out_pvd;

  for (genvar t = 0; t < Subs; t++) begin : g_way_ok
    for (genvar s = 0; s < Sets; s++) begin : g_s
      for (genvar w = 0; w < Ways; w++) begin : g_w
        assign way_ok[t][s][w] = same(ram_next[t][s][w], sh_q[t][s][w]);
      end
    end
  end

  for (genvar p = 0; p < KP_CLASSES; p++) begin : g_pair_ok
    assign dut_pairs[p].valid = dut.pairs_valid_q[p];
    assign dut_pairs[p].tag   = '0;
    assign dut_pairs[p].tat_a = dut.pairs_ta_q[p];
    assign dut_pairs[p].tat_b = dut.pairs_tb_q[p];
    if (p < Pairs) begin : g_used
      assign pair_ok[p] = same(dut_pairs[p], shp_q[p]);
    end else begin : g_unused
      assign pair_ok[p] = !dut_pairs[p].valid;
    end
  end

  `KT_ASSERT_ALWAYS(result_serial, !push_due || out_pvd == exp_pvd_q)
  `KT_ASSERT_ALWAYS(table_serial, sweep || &way_ok)
  `KT_ASSERT_ALWAYS(pairs_serial, sweep || &pair_ok)

  // ---------------------------------------------------------------------------
  // PROPERTY 2: ONE WAY PER FLOW
  // ---------------------------------------------------------------------------
  // Ops here carry any two sets with any tag, so keys that share one set and
  // the tag meet. The rule that holds is one way of a tag per set.
  logic ram_dup;

  always_comb begin
    ram_dup = 1'b0;
    for (int t = 0; t < Subs; t++) begin
      for (int s = 0; s < Sets; s++) begin
        for (int a = 0; a < Ways; a++) begin
          for (int b = a + 1; b < Ways; b++) begin
            if (ram_next[t][s][a].valid && ram_next[t][s][b].valid
                && ram_next[t][s][a].tag == ram_next[t][s][b].tag) begin
              ram_dup = 1'b1;
            end
          end
        end
      end
    end
  end

  `KT_ASSERT_ALWAYS(one_way, sweep || !ram_dup)

  // ---------------------------------------------------------------------------
  // PROPERTY 3: SCRUBBING IS INVISIBLE
  // ---------------------------------------------------------------------------
  // Checked on the serial shadow at c4, which property 1 ties to the design.
  // The simulator also checks the design's own results against it.
  outcome_t out_outcome;

  assign out_outcome = '{shared: out_pvd.shared, result: out_pvd.result, delay: out_pvd.delay};

  `KT_ASSERT_ALWAYS(unscrubbed_outcome, !at_meter.pkt || sh_out == ns_out)

  // Local form. A context the design invalidates outside the sweep was
  // removed by the scrub at c5, with both TATs at or below its limit. Ghost
  // copies of the removed TATs then stay idle for every later packet that
  // looks at the context, until the context is valid again.
  localparam int unsigned KeepLog2 = KP_TAT_W - 2;  // ghost kept while within 2^44 of t_ref

  typedef struct packed {
    logic live_a;
    logic live_b;
    tat_t tat_a;
    tat_t tat_b;
  } ghost_t;

  ghost_t    [Subs-1:0][Sets-1:0][Ways-1:0] ghost_way_q;
  ghost_t    [Pairs-1:0]          ghost_pair_q;
  kp_entry_t [Pairs-1:0]          pair_before_q;
  logic      [Subs-1:0][Sets-1:0][Ways-1:0] way_drop;
  logic      [Pairs-1:0]          pair_drop;
  logic                           drop_ok;
  logic                           ghosts_idle;

  // A removed TAT is followed only while it lies less than 2^44 below the
  // limit, and dropped once t_ref is 2^44 past it. Farther apart, the 46-bit
  // difference can no longer order the two.
  function automatic logic kept(tat_t tat, tat_t base);
    return d(tat, base) > -(diff_t'(1) <<< KeepLog2);
  endfunction

  function automatic ghost_t removed(kp_entry_t e, tat_t limit);
    ghost_t g;
    g.live_a = kept(e.tat_a, limit);
    g.live_b = kept(e.tat_b, limit);
    g.tat_a  = e.tat_a;
    g.tat_b  = e.tat_b;
    return g;
  endfunction

  function automatic ghost_t aged(ghost_t g);
    g.live_a = g.live_a && kept(g.tat_a, floor_q);
    g.live_b = g.live_b && kept(g.tat_b, floor_q);
    return g;
  endfunction

  function automatic logic ghost_idle(ghost_t g, tat_t now);
    return (!g.live_a || !above(g.tat_a, now)) && (!g.live_b || !above(g.tat_b, now));
  endfunction

  always_comb begin
    drop_ok = 1'b1;
    for (int t = 0; t < Subs; t++) begin
      for (int s = 0; s < Sets; s++) begin
        for (int w = 0; w < Ways; w++) begin
          way_drop[t][s][w] = !sweep && ram[t][s][w].valid && !ram_next[t][s][w].valid;
          if (way_drop[t][s][w] && !(at_push.scrub && idle(ram[t][s][w], at_push.limit))) begin
            drop_ok = 1'b0;
          end
        end
      end
    end
    for (int p = 0; p < Pairs; p++) begin
      pair_drop[p] = !sweep && pair_before_q[p].valid && !dut_pairs[p].valid;
      if (pair_drop[p] && !(at_push.scrub && idle(pair_before_q[p], at_push.limit))) begin
        drop_ok = 1'b0;
      end
    end
  end

  always_comb begin
    ghosts_idle = 1'b1;
    if (at_push.pkt && metered(at_push.op)) begin
      ghosts_idle = ghost_idle(ghost_pair_q[pair_of(at_push.op)], at_push.op.rec.now);
      for (int t = 0; t < Subs; t++) begin
        for (int w = 0; w < Ways; w++) begin
          ghosts_idle = ghosts_idle
                        && ghost_idle(ghost_way_q[t][at_push.op.rec.set[t][SetW-1:0]][w],
                                      at_push.op.rec.now);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_way_q  <= '0;
      ghost_pair_q <= '0;
    end else begin
      for (int t = 0; t < Subs; t++) begin
        for (int s = 0; s < Sets; s++) begin
          for (int w = 0; w < Ways; w++) begin
            if (sweep || ram_next[t][s][w].valid) begin
              ghost_way_q[t][s][w] <= '0;
            end else if (way_drop[t][s][w]) begin
              ghost_way_q[t][s][w] <= removed(ram[t][s][w], at_push.limit);
            end else begin
              ghost_way_q[t][s][w] <= aged(ghost_way_q[t][s][w]);
            end
          end
        end
      end
      for (int p = 0; p < Pairs; p++) begin
        if (sweep || dut_pairs[p].valid) begin
          ghost_pair_q[p] <= '0;
        end else if (pair_drop[p]) begin
          ghost_pair_q[p] <= removed(pair_before_q[p], at_push.limit);
        end else begin
          ghost_pair_q[p] <= aged(ghost_pair_q[p]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pair_before_q <= dut_pairs[Pairs-1:0];
  end

  `KT_ASSERT_ALWAYS(scrub_limit, drop_ok)
  `KT_ASSERT_ALWAYS(scrubbed_idle, ghosts_idle)

  // ---------------------------------------------------------------------------
  // PROPERTY 4: NOTHING LOST OR DUPLICATED
  // ---------------------------------------------------------------------------
  // Sequence numbers are consecutive at issue, so a push exactly five cycles
  // after each issue, carrying that op's verdict, keeps order and count.
  `KT_ASSERT_ALWAYS(push_once, out_push == push_due)
  `KT_ASSERT_ALWAYS(push_seq, !push_due || out_pvd.vrd == stage_q[PushStage].op.vrd)
  `KT_ASSERT_ALWAYS(reserve_at_issue, out_reserve == pkt_issue)
  `KT_ASSERT_ALWAYS(issue_in_slot, !(pkt_issue || scrub_issue) || (phase_q == 2'd0 && !sweep))

  // ---------------------------------------------------------------------------
  // PROPERTY 5: PROGRESS
  // ---------------------------------------------------------------------------
  // An op at issue with a credit in every cycle issues within WaitMax cycles,
  // and the scrubber gets a slot after at most 63 packet slots in a row.
  logic [2:0]      wait_q;
  logic [RunW-1:0] run_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
      run_q  <= '0;
    end else begin
      wait_q <= (op_valid_i && out_credit_i && !sweep && !pkt_issue) ? wait_q + 3'd1 : '0;
      if (scrub_issue) begin
        run_q <= '0;
      end else if (pkt_issue && running) begin
        run_q <= run_q + RunW'(1);
      end
    end
  end

  `KT_ASSERT_ALWAYS(issue_bound, wait_q <= 3'(WaitMax))
  `KT_ASSERT_ALWAYS(scrub_bound, run_q <= RunW'(KP_FORCE_SCRUB))
  `KT_ASSERT_ALWAYS(scrub_forced,
                    !(phase_q == 2'd0 && running && run_q == RunW'(KP_FORCE_SCRUB)) || scrub_issue)

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  logic cover_hit_bypassed;
  logic cover_shared_full;
  logic cover_scrub_way;
  logic cover_pace_drop;
  logic cover_scrub_met;

  assign cover_hit_bypassed = dut.look_live_q && dut.op0_q.kind == 2'd1 && dut.op0_q.keyed
                              && dut.any_hit
                              && |(dut.view_own_q & dut.view_byp_q
                                   & (dut.hit_sub ? {{Ways{1'b1}}, {Ways{1'b0}}}
                                                  : {{Ways{1'b0}}, {Ways{1'b1}}}));
  assign cover_shared_full = push_due && exp_pvd_q.shared && !exp_pvd_q.not_keyed;
  assign cover_scrub_way = dut.phase_q == 2'd1 && dut.op1_q.kind == 2'd2 && dut.op1_q.wr_way;
  assign cover_pace_drop = push_due && exp_pvd_q.result.cause == KP_DROP_PACE;

  // A packet finds its way cleared where the unscrubbed shadow keeps it idle
  function automatic logic own_in(cands_t cands, int unsigned t, kp_op_t op);
    logic found;
    found = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      found = found || (cands[t][w].valid && cands[t][w].tag == op.rec.tag);
    end
    return found;
  endfunction

  always_comb begin
    cover_scrub_met = 1'b0;
    for (int t = 0; t < Subs; t++) begin
      cover_scrub_met = cover_scrub_met
                        || (at_meter.pkt && metered(at_meter.op) && at_meter.op.rec.keyed
                            && own_in(cands_of(ns_q, op_sets), t, at_meter.op)
                            && !own_in(cands_of(sh_q, op_sets), t, at_meter.op));
    end
  end

  `KT_COVER(hit_bypassed, cover_hit_bypassed)
  `KT_COVER(shared_full, cover_shared_full)
  `KT_COVER(scrub_way, cover_scrub_way)
  `KT_COVER(pace_drop, cover_pace_drop)
  `KT_COVER(scrub_met, cover_scrub_met)

`ifdef KT_POL_REACH
  // Each reachability task keeps one of these and expects it to fail, which
  // gives the trace that reaches the case.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      reach_hit_bypassed : assert (!cover_hit_bypassed);
      reach_shared_full : assert (!cover_shared_full);
      reach_scrub_way : assert (!cover_scrub_way);
      reach_pace_drop : assert (!cover_pace_drop);
      reach_scrub_met : assert (!cover_scrub_met);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
`ifndef KT_POL_NO_HELPERS
  logic [OwedW-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    for (int k = 0; k < Stages; k++) begin
      in_flight = in_flight + OwedW'(stage_q[k].pkt);
    end
  end

  `KT_ASSERT_ALWAYS(h_phase, dut.phase_q == phase_q && phase_q != 2'd3)
  `KT_ASSERT_ALWAYS(h_visit, {dut.visit_sub_q, dut.visit_set_q, dut.visit_way_q} == visit_q
                             && dut.visit_pair_q == 4'(visit_q))
  `KT_ASSERT_ALWAYS(h_owed, dut.owed_q == in_flight)
  `KT_ASSERT_ALWAYS(h_run, run_q <= RunW'(dut.run_q) && dut.run_q <= 6'(KP_FORCE_SCRUB))
  `KT_ASSERT_ALWAYS(h_wait, wait_q <= 3'd2 || dut.run_q == '0)

  // Record of the op at c4 and c5, against the serial choice
  choice_t  sh_choice_q;
  logic     rec_ok;
  logic     res_ok;
  logic     op_kind_ok;
  kp_entry_t sh_ctx_q;

  always_ff @(posedge clk_i) begin
    sh_choice_q <= sh_choice;
  end

  assign sh_ctx_q = sh_choice_q.use_pair
                    ? shp_q[pair_of(at_push.op)]
                    : sh_q[sh_choice_q.sub][at_push.op.rec.set[sh_choice_q.sub][SetW-1:0]]
                          [sh_choice_q.way];

  always_comb begin
    op_kind_ok = dut.op1_q.kind == (at_meter.pkt ? 2'd1 : (at_meter.scrub ? 2'd2 : 2'd0));
    rec_ok     = 1'b1;
    if (at_meter.pkt) begin
      rec_ok = dut.op1_q.metered == metered(at_meter.op)
               && dut.op1_q.keyed == at_meter.op.rec.keyed
               && dut.op1_q.a_en == at_meter.op.a.en
               && dut.op1_q.b_police == (at_meter.op.b.en && !at_meter.op.cls.b_pacer)
               && dut.op1_q.b_pace == (at_meter.op.b.en && at_meter.op.cls.b_pacer)
               && dut.op1_q.red_drop == at_meter.op.cls.red_drop
               && dut.op1_q.set == op_sets
               && dut.op1_q.tag == at_meter.op.rec.tag
               && dut.op1_q.pair == KT_CLASS_W'(op_pair)
               && dut.op1_q.now == at_meter.op.rec.now
               && dut.op1_q.tol_a == at_meter.op.a.tol
               && dut.op1_q.tol_b == at_meter.op.b.tol
               && dut.op1_q.inc_a == (at_meter.op.a.en ? at_meter.op.a.inc : '0)
               && dut.op1_q.inc_b == (at_meter.op.b.en ? at_meter.op.b.inc : '0)
               && dut.op1_q.vrd == at_meter.op.vrd
               && dut.op1_q.len == at_meter.op.rec.len
               && dut.op1_q.len_sat == at_meter.op.rec.len_sat
               && dut.op1_q.use_pair == (metered(at_meter.op) && sh_choice.use_pair)
               && dut.op1_q.wr_pair == (metered(at_meter.op) && sh_choice.use_pair)
               && dut.op1_q.wr_way == (metered(at_meter.op) && !sh_choice.use_pair)
               && (!metered(at_meter.op) || sh_choice.use_pair
                   || (dut.op1_q.sub == sh_choice.sub && dut.op1_q.way == sh_choice.way));
    end else if (at_meter.scrub) begin
      rec_ok = {dut.op1_q.sub, dut.op1_q.set[0], dut.op1_q.way} == at_meter.visit
               && dut.op1_q.set[1] == dut.op1_q.set[0]
               && dut.op1_q.pair == KT_CLASS_W'(at_meter.visit)
               && dut.op1_q.keyed
               && dut.op1_q.now == at_meter.tref
               && dut.op1_q.wr_way == cleared(sh_q[at_meter.visit[VisitW-1]]
                                                 [at_meter.visit[VisitW-2:WayW]]
                                                 [at_meter.visit[WayW-1:0]], at_meter.limit)
               && !dut.op1_q.use_pair;
    end
  end

  always_comb begin
    res_ok = 1'b1;
    if (at_push.pkt && metered(at_push.op)) begin
      res_ok = dut.res_ta_q == sh_ctx_q.tat_a && dut.res_tb_q == sh_ctx_q.tat_b && dut.wb_valid_q;
    end else if (at_push.scrub) begin
      res_ok = !dut.wb_valid_q;
    end
  end

  // Candidate view and differences of the op at c3. A scrub visit reads only
  // its own sub-table.
  stage_t                    at_look;
  logic                      look_table;
  logic [Subs-1:0][SetW-1:0] look_sets;
  logic [Subs-1:0]           look_read;
  logic [KT_CLASS_W-1:0]     look_pair;
  tat_t                      look_now;
  tat_t                      look_inc_a;
  tat_t                      look_inc_b;
  cands_t                    look_cands;
  logic                      view_ok;

  assign at_look    = stage_q[MeterStage-1];
  assign look_table = at_look.scrub || (at_look.pkt && metered(at_look.op));
  assign look_sets  = at_look.scrub ? {Subs{at_look.visit[VisitW-2:WayW]}}
                                    : {at_look.op.rec.set[1][SetW-1:0],
                                       at_look.op.rec.set[0][SetW-1:0]};
  assign look_read  = at_look.scrub ? Subs'(1) << at_look.visit[VisitW-1]
                                    : {Subs{at_look.op.rec.keyed}};
  assign look_pair  = at_look.scrub ? KT_CLASS_W'(at_look.visit) : KT_CLASS_W'(pair_of(at_look.op));
  assign look_now   = at_look.scrub ? at_look.limit : at_look.op.rec.now;
  assign look_inc_a = at_look.pkt && at_look.op.a.en ? tat_t'(at_look.op.a.inc) : '0;
  assign look_inc_b = at_look.pkt && at_look.op.b.en ? tat_t'(at_look.op.b.inc) : '0;
  assign look_cands = cands_of(sh_q, look_sets);

  function automatic logic ctx_ok(logic valid, kp_entry_t e, int unsigned c);
    return !valid || (dut.tat_a_q[c] == e.tat_a && dut.tat_b_q[c] == e.tat_b
                      && dut.d_a_q[c] == e.tat_a - look_now && dut.d_b_q[c] == e.tat_b - look_now
                      && dut.sum_a[c] == e.tat_a + look_inc_a
                      && dut.sum_b[c] == e.tat_b + look_inc_b);
  endfunction

  always_comb begin
    kp_entry_t pair_e;
    kp_entry_t e;
    logic      own;
    pair_e  = (32'(look_pair) < Pairs) ? shp_q[ClassW'(look_pair)] : '0;
    view_ok = dut.now_q == look_now
              && (at_look.scrub || (dut.now_inc_a_q == at_look.op.rec.now + look_inc_a
                                    && dut.now_inc_b_q == at_look.op.rec.now + look_inc_b))
              && dut.pair_valid_q == pair_e.valid && ctx_ok(pair_e.valid, pair_e, Subs)
              && (!pair_e.valid || (dut.pair_above_a_q == above(pair_e.tat_a, look_now)
                                    && dut.pair_above_b_q == above(pair_e.tat_b, look_now)));
    for (int t = 0; t < Subs; t++) begin
      for (int w = 0; w < Ways; w++) begin
        e = look_cands[t][w];
        if (look_read[t]) begin
          view_ok = view_ok && dut.view_valid_q[t*Ways+w] == e.valid
                    && (!e.valid || (dut.above_a_q[t*Ways+w] == above(e.tat_a, look_now)
                                     && dut.above_b_q[t*Ways+w] == above(e.tat_b, look_now)));
          if (!at_look.scrub) begin
            own     = e.valid && e.tag == at_look.op.rec.tag;
            view_ok = view_ok
                      && (!e.valid || dut.view_match_q[t*Ways+w] == (e.tag == at_look.op.rec.tag))
                      && dut.view_own_q[t*Ways+w] == own && ctx_ok(own, e, t);
          end
        end
      end
    end
  end

  `KT_ASSERT_ALWAYS(h_view, !(phase_q == 2'd0 && look_table) || view_ok)
  `KT_ASSERT_ALWAYS(h_op1_kind, phase_q != 2'd1 || op_kind_ok)
  `KT_ASSERT_ALWAYS(h_op1_rec, phase_q != 2'd1 || rec_ok)
  `KT_ASSERT_ALWAYS(h_result, phase_q != 2'd2 || res_ok)

  // Removed TATs at or below the floor, and not far below it
  function automatic logic ghost_near(logic live, tat_t tat);
    return !live || (d(tat, floor_q) <= 0
                     && d(tat, floor_q) > -((diff_t'(1) <<< KeepLog2) + (diff_t'(1) <<< 41)));
  endfunction

  for (genvar t = 0; t < Subs; t++) begin : g_h_ghost
    for (genvar s = 0; s < Sets; s++) begin : g_s
      for (genvar w = 0; w < Ways; w++) begin : g_w
        `KT_ASSERT_ALWAYS(h_ghost_way, sweep || (ghost_near(ghost_way_q[t][s][w].live_a,
                                                            ghost_way_q[t][s][w].tat_a)
                                                  && ghost_near(ghost_way_q[t][s][w].live_b,
                                                                ghost_way_q[t][s][w].tat_b)))
      end
    end
  end

  for (genvar p = 0; p < Pairs; p++) begin : g_h_ghost_pair
    `KT_ASSERT_ALWAYS(h_ghost_pair, sweep || (ghost_near(ghost_pair_q[p].live_a, ghost_pair_q[p].tat_a)
                                               && ghost_near(ghost_pair_q[p].live_b,
                                                             ghost_pair_q[p].tat_b)))
  end

  // A scrub's limit is at or below the floor and the time of every younger
  // packet, and removed TATs are at or below the time of every packet in flight
  function automatic logic below(tat_t x, tat_t y, int unsigned log2);
    return d(x, y) <= 0 && d(x, y) > -(diff_t'(1) <<< log2);
  endfunction

  logic flight_ok;

  always_comb begin
    flight_ok = 1'b1;
    for (int j = 0; j < Stages; j++) begin
      if (stage_q[j].scrub) begin
        flight_ok = flight_ok && below(stage_q[j].limit, floor_q, 41);
        for (int k = 0; k < j; k++) begin
          if (stage_q[k].pkt) begin
            flight_ok = flight_ok && below(stage_q[j].limit, stage_q[k].op.rec.now, 41);
          end
        end
      end
    end
    for (int k = 0; k < Stages; k++) begin
      if (stage_q[k].pkt) begin
        for (int t = 0; t < Subs; t++) begin
          for (int s = 0; s < Sets; s++) begin
            for (int w = 0; w < Ways; w++) begin
              flight_ok = flight_ok
                          && (!ghost_way_q[t][s][w].live_a
                              || below(ghost_way_q[t][s][w].tat_a, stage_q[k].op.rec.now,
                                       KeepLog2 + 1))
                          && (!ghost_way_q[t][s][w].live_b
                              || below(ghost_way_q[t][s][w].tat_b, stage_q[k].op.rec.now,
                                       KeepLog2 + 1));
            end
          end
        end
        for (int p = 0; p < Pairs; p++) begin
          flight_ok = flight_ok
                      && (!ghost_pair_q[p].live_a
                          || below(ghost_pair_q[p].tat_a, stage_q[k].op.rec.now, KeepLog2 + 1))
                      && (!ghost_pair_q[p].live_b
                          || below(ghost_pair_q[p].tat_b, stage_q[k].op.rec.now, KeepLog2 + 1));
        end
      end
    end
  end

  `KT_ASSERT_ALWAYS(h_ghost_flight, sweep || flight_ok)

  // Reset sweep
  `KT_ASSERT_ALWAYS(h_sweep_start, sweep || dut.sweep_q == '0)
  `KT_ASSERT_ALWAYS(h_state, dut.state_q != 2'd3 && sweep == (dut.state_q == 2'd0))

  for (genvar t = 0; t < Subs; t++) begin : g_h_swept
    for (genvar s = 0; s < Sets; s++) begin : g_s
      for (genvar w = 0; w < Ways; w++) begin : g_w
        `KT_ASSERT_ALWAYS(h_swept, !sweep || SetW'(s) >= dut.sweep_q || !ram[t][s][w].valid)
      end
    end
  end
`endif

endmodule
