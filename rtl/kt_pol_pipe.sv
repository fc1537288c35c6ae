// Policer pipeline: slot issue, set bypass, lookup, metering, scrubbing and sweeps.
`include "kt_assert.svh"

module kt_pol_pipe
  import kt_pkg::*;
  import kt_pol_pkg::*;
#(
  parameter int unsigned Sets = KP_SETS,  // sets of one sub-table
  parameter int unsigned Ways = KP_WAYS,
  localparam int unsigned SetW = $clog2(Sets)
) (
  input logic        clk_i,
  input logic        rst_ni,
  input logic [63:0] time_ns_i,

  // Rate unit
  input  logic                  op_valid_i,
  input  kp_op_t                op_i,
  output logic                  op_ready_o,
  input  logic                  held_valid_i,
  input  logic   [KP_TAT_W-1:0] held_now_i,

  // Join
  input logic                oldest_valid_i,
  input logic [KP_TAT_W-1:0] oldest_now_i,
  input logic                join_empty_i,

  // Registers
  input logic [KP_TOL_W-1:0] max_tol_i,

  // Holds on the inputs
  output logic hold_first_o,
  output logic hold_rate_o,

  // Flow table
  output logic      [KP_SUBS-1:0]           tbl_rd_o,
  output logic      [KP_SUBS-1:0][SetW-1:0] tbl_rd_sets_o,
  input  kp_entry_t [KP_SUBS-1:0][Ways-1:0] tbl_entries_i,
  output logic                              tbl_wr_o,
  output logic      [   SetW-1:0]           tbl_wr_set_o,
  output logic      [KP_SUBS-1:0][Ways-1:0] tbl_wr_ways_o,
  output kp_entry_t [   Ways-1:0]           tbl_entries_o,

  // Output queue
  input  logic    out_credit_i,
  output logic    out_reserve_o,
  output logic    out_push_o,
  output kp_pvd_t out_pvd_o,

  // Status
  output logic    init_done_o,
  output logic    step_busy_o,
  output kp_evt_t evt_o
);

  localparam int unsigned Subs = KP_SUBS;
  localparam int unsigned SubW = KP_SUB_W;
  localparam int unsigned WayW = $clog2(Ways);
  localparam int unsigned Cands = Subs * Ways;  // ways of both candidate sets
  localparam int unsigned PairW = $clog2(KP_CLASSES);
  localparam int unsigned DiffW = KP_TOL_W + KP_FRAC_W;  // a delay before the shift
  localparam int unsigned RunW = $clog2(KP_FORCE_SCRUB + 1);
  localparam int unsigned OutW = $clog2(KP_OUT_DEPTH + 1);
  localparam int unsigned SweepW = SetW;  // both sub-tables at once
  localparam logic [64:0] StepMax = 65'(1) << KP_STEP_LOG2;

  typedef logic [KP_TAT_W-1:0] tat_t;

  typedef enum logic [1:0] {
    KIND_NONE  = 2'd0,
    KIND_PKT   = 2'd1,
    KIND_SCRUB = 2'd2
  } op_kind_e;

  typedef enum logic [1:0] {
    ST_SWEEP = 2'd0,
    ST_RUN   = 2'd1,
    ST_DRAIN = 2'd2
  } state_e;

  // ---------------------------------------------------------------------------
  // OP RECORD
  // ---------------------------------------------------------------------------
  typedef struct packed {
    op_kind_e                  kind;
    logic                      metered;
    logic                      keyed;
    logic                      a_en;
    logic                      b_police;  // meter B as a peak policer
    logic                      b_pace;    // meter B as a pacer
    logic                      red_drop;
    logic [Subs-1:0][SetW-1:0] set;       // candidate set of each sub-table
    logic [SubW-1:0]           sub;       // visited or chosen sub-table
    logic [WayW-1:0]           way;       // visited way of a scrub, chosen way of a packet
    logic [KP_TAG_W-1:0]       tag;
    logic [PairW-1:0]          pair;
    tat_t                      now;       // t_ref for a scrub visit
    logic [KP_TOL_W-1:0]       tol_a;
    logic [KP_TOL_W-1:0]       tol_b;
    logic [KP_INC_W-1:0]       inc_a;
    logic [KP_INC_W-1:0]       inc_b;
    logic [KT_VRD_W-1:0]       vrd;
    logic [KP_LEN_W-1:0]       len;
    logic                      len_sat;
    // Lookup result, from c3
    logic                      use_pair;
    logic                      wr_way;
    logic                      wr_pair;
  } op_t;

  // ---------------------------------------------------------------------------
  // SLOT PHASE AND STATE
  // ---------------------------------------------------------------------------
  logic   [       1:0] phase_q;
  state_e              state_q;
  logic                init_done_q;
  logic   [SweepW-1:0] sweep_q;
  logic                sweep_last;
  logic                drained;
  logic                step_q;
  logic                running;  // no sweep and no time step handled

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 1'b1;
    end
  end

  assign sweep_last = sweep_q == SweepW'(Sets - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= ST_SWEEP;
      init_done_q <= 1'b0;
      sweep_q     <= '0;
    end else begin
      unique case (state_q)
        ST_SWEEP: begin
          sweep_q <= sweep_q + 1'b1;
          if (sweep_last) begin
            state_q     <= ST_RUN;
            init_done_q <= 1'b1;
          end
        end
        ST_RUN: begin
          if (step_q) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (drained) begin
            state_q <= ST_SWEEP;
          end
        end
        default: state_q <= ST_SWEEP;
      endcase
    end
  end

  assign running      = state_q == ST_RUN && !step_q;
  assign hold_first_o = !running;
  assign hold_rate_o  = state_q == ST_SWEEP;
  assign init_done_o  = init_done_q;
  assign step_busy_o  = init_done_q && !running;

  // ---------------------------------------------------------------------------
  // TIME STEPS
  // ---------------------------------------------------------------------------
  // The input time is registered before the compares, because its port budget
  // leaves too little of the cycle for two 64-bit compares. A jump is seen one
  // cycle late and first beats are held from the cycle after that.
  logic [63:0] time_q;
  logic [63:0] time_prev_q;
  logic [64:0] time_max_q;  // one bit wider, so time near 2^64 raises no false step
  logic [ 1:0] time_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_valid_q <= '0;
      step_q       <= 1'b0;
    end else begin
      time_valid_q <= {time_valid_q[0], 1'b1};
      step_q       <= time_valid_q[1] && (time_q < time_prev_q || {1'b0, time_q} > time_max_q);
    end
  end

  always_ff @(posedge clk_i) begin
    time_q      <= time_ns_i;
    time_prev_q <= time_q;
    time_max_q  <= {1'b0, time_q} + StepMax;
  end

  // ---------------------------------------------------------------------------
  // SCRUB REFERENCE TIME
  // ---------------------------------------------------------------------------
  // t_ref is taken at issue, and the largest tolerance, registered here
  // because it comes from far away and changes rarely, comes off at c1
  tat_t                tref;
  logic [KP_TOL_W-1:0] max_tol_q;

  always_ff @(posedge clk_i) begin
    max_tol_q <= max_tol_i;
  end

  always_comb begin
    if (held_valid_i) begin
      tref = held_now_i;
    end else if (oldest_valid_i) begin
      tref = oldest_now_i;
    end else begin
      tref = {time_ns_i[KP_TAT_INT_W-1:0], KP_FRAC_W'(0)};
    end
  end

  // ---------------------------------------------------------------------------
  // ISSUE (c0)
  // ---------------------------------------------------------------------------
  op_t                     op0_q;  // c1 to c3
  // The profile fields are spent by c4 and are left for synthesis to remove
  /* verilator lint_off UNUSEDSIGNAL */
  op_t                     op1_q;  // c4 to c6
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    slot_open;
  logic                    scrub_forced;
  logic                    pkt_issue;
  logic                    scrub_issue;
  logic                    op_metered;
  logic        [ RunW-1:0] run_q;
  /* verilator lint_off UNUSEDSIGNAL */
  kt_verdict_t             op_vrd;  // only the class selects the pair
  /* verilator lint_on UNUSEDSIGNAL */
  op_t                     issue_op;
  logic        [ SubW-1:0] visit_sub_q;
  logic        [ SetW-1:0] visit_set_q;
  logic        [ WayW-1:0] visit_way_q;
  logic        [PairW-1:0] visit_pair_q;

  assign slot_open     = phase_q == 2'd0 && state_q != ST_SWEEP;
  assign scrub_forced  = run_q == RunW'(KP_FORCE_SCRUB) && running;
  assign pkt_issue     = slot_open && op_valid_i && out_credit_i && !scrub_forced;
  assign scrub_issue   = slot_open && !pkt_issue && running;
  assign op_metered    = op_i.a.en || op_i.b.en;
  assign op_vrd        = kt_verdict_t'(op_i.vrd);

  assign op_ready_o    = pkt_issue;
  assign out_reserve_o = pkt_issue;

  always_comb begin
    issue_op = '0;
    if (pkt_issue) begin
      issue_op.kind     = KIND_PKT;
      issue_op.metered  = op_metered;
      issue_op.keyed    = op_i.rec.keyed;
      issue_op.a_en     = op_i.a.en;
      issue_op.b_police = op_i.b.en && !op_i.cls.b_pacer;
      issue_op.b_pace   = op_i.b.en && op_i.cls.b_pacer;
      issue_op.red_drop = op_i.cls.red_drop;
      for (int t = 0; t < Subs; t++) begin
        issue_op.set[t] = op_i.rec.set[t][SetW-1:0];
      end
      issue_op.tag     = op_i.rec.tag;
      issue_op.pair    = op_vrd.cls;
      issue_op.now     = op_i.rec.now;
      issue_op.tol_a   = op_i.a.tol;
      issue_op.tol_b   = op_i.b.tol;
      issue_op.inc_a   = op_i.a.en ? op_i.a.inc : '0;
      issue_op.inc_b   = op_i.b.en ? op_i.b.inc : '0;
      issue_op.vrd     = op_i.vrd;
      issue_op.len     = op_i.rec.len;
      issue_op.len_sat = op_i.rec.len_sat;
    end else if (scrub_issue) begin
      issue_op.kind  = KIND_SCRUB;
      issue_op.keyed = 1'b1;
      issue_op.set   = {Subs{visit_set_q}};
      issue_op.sub   = visit_sub_q;
      issue_op.way   = visit_way_q;
      issue_op.pair  = visit_pair_q;
      issue_op.now   = tref;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      if (scrub_issue) begin
        run_q <= '0;
      end else if (pkt_issue && run_q != RunW'(KP_FORCE_SCRUB)) begin
        run_q <= run_q + 1'b1;
      end
    end
  end

  // Visit q = Ways * (Sets * sub + set) + way, with its shared pair q mod 16
  logic visit_last_way;
  logic visit_last;

  assign visit_last_way = visit_way_q == WayW'(Ways - 1);
  assign visit_last     = visit_last_way && visit_set_q == SetW'(Sets - 1)
                          && visit_sub_q == SubW'(Subs - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      visit_sub_q  <= '0;
      visit_set_q  <= '0;
      visit_way_q  <= '0;
      visit_pair_q <= '0;
    end else if (scrub_issue) begin
      visit_way_q  <= visit_last_way ? '0 : visit_way_q + 1'b1;
      visit_pair_q <= visit_last ? '0 : visit_pair_q + 1'b1;
      if (visit_last_way) begin
        {visit_sub_q, visit_set_q} <= visit_last ? '0 : {visit_sub_q, visit_set_q} + 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < Subs; t++) begin
      tbl_rd_o[t]      = (pkt_issue && op_metered && op_i.rec.keyed)
                         || (scrub_issue && visit_sub_q == SubW'(t));
      tbl_rd_sets_o[t] = pkt_issue ? op_i.rec.set[t][SetW-1:0] : visit_set_q;
    end
  end

  // ---------------------------------------------------------------------------
  // CANDIDATE VIEW (c1)
  // ---------------------------------------------------------------------------
  // Valid bit and tag come from the op one slot older when it writes the
  // way, because its writeback lands after this op's read. That op decided
  // at its c3, so its record holds the answer now. Its TATs follow at c2.
  // Way c of the view is way c mod Ways of sub-table c / Ways.
  logic                  uses_table;
  logic                  view_load;
  logic                  older_pkt;
  logic [     Cands-1:0] cand_byp;
  logic [     Cands-1:0] cand_valid;
  logic [     Cands-1:0] cand_match;
  logic [     Cands-1:0] view_valid_q;
  logic [     Cands-1:0] view_match_q;
  logic [     Cands-1:0] view_own_q;  // valid with the tag, at most one per set
  logic [     Cands-1:0] view_byp_q;
  tat_t [     Cands-1:0] view_ta_q;
  tat_t [     Cands-1:0] view_tb_q;
  logic                  pair_valid_q;
  logic                  pair_byp_q;
  tat_t                  pair_ta_q;
  tat_t                  pair_tb_q;
  tat_t                  now_q;  // scrub limit for a scrub visit
  tat_t                  now_inc_a_q;
  tat_t                  now_inc_b_q;
  logic [KP_CLASSES-1:0] pairs_valid_q;
  tat_t [KP_CLASSES-1:0] pairs_ta_q;
  tat_t [KP_CLASSES-1:0] pairs_tb_q;

  assign uses_table = op0_q.kind == KIND_SCRUB || (op0_q.kind == KIND_PKT && op0_q.metered);
  assign view_load  = phase_q == 2'd1 && uses_table;
  assign older_pkt  = op1_q.kind == KIND_PKT;

  always_comb begin
    for (int t = 0; t < Subs; t++) begin
      for (int w = 0; w < Ways; w++) begin
        cand_byp[t*Ways+w] = op1_q.wr_way && op1_q.sub == SubW'(t) && op1_q.set[t] == op0_q.set[t]
                             && op1_q.way == WayW'(w);
        if (cand_byp[t*Ways+w]) begin
          cand_valid[t*Ways+w] = older_pkt;
          cand_match[t*Ways+w] = op1_q.tag == op0_q.tag;
        end else begin
          cand_valid[t*Ways+w] = tbl_entries_i[t][w].valid;
          cand_match[t*Ways+w] = tbl_entries_i[t][w].tag == op0_q.tag;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (view_load) begin
      view_valid_q <= cand_valid;
      view_match_q <= cand_match;
      view_own_q   <= cand_valid & cand_match;
      view_byp_q   <= cand_byp & {Cands{older_pkt}};
      for (int t = 0; t < Subs; t++) begin
        for (int w = 0; w < Ways; w++) begin
          view_ta_q[t*Ways+w] <= tbl_entries_i[t][w].tat_a;
          view_tb_q[t*Ways+w] <= tbl_entries_i[t][w].tat_b;
        end
      end
      if (op1_q.wr_pair && op1_q.pair == op0_q.pair) begin
        pair_valid_q <= older_pkt;
        pair_byp_q   <= older_pkt;
      end else begin
        pair_valid_q <= pairs_valid_q[op0_q.pair];
        pair_byp_q   <= 1'b0;
      end
      pair_ta_q <= pairs_ta_q[op0_q.pair];
      pair_tb_q <= pairs_tb_q[op0_q.pair];
      now_q       <= (op0_q.kind == KIND_SCRUB) ? op0_q.now - tat_t'({max_tol_q, KP_FRAC_W'(0)})
                                                : op0_q.now;
      now_inc_a_q <= op0_q.now + tat_t'(op0_q.inc_a);
      now_inc_b_q <= op0_q.now + tat_t'(op0_q.inc_b);
    end
  end

  // ---------------------------------------------------------------------------
  // DIFFERENCES AND IDLE WAYS (c2)
  // ---------------------------------------------------------------------------
  // The result of the op one slot older was registered at the end of c1 and
  // replaces a bypassed way or pair here. This closes one flow's TAT loop in
  // three cycles: difference, compare and choice, update. Differences and
  // sums are formed on the result and on the view in parallel and selected
  // after the adders, which keeps the bypass select off the carry chains.
  // TAT + inc waits for c3, beside the tolerance compares, because c2 already
  // holds the own-way select and a difference per TAT.
  // The own way of each set and the shared pair go on as contexts, because
  // an inserted way starts new. Whether an own way is busy, and so a hit, is
  // known only from the d(TAT, now) > 0 bits that every way keeps for the busy
  // count, so both own ways are carried to c3.
  localparam int unsigned Ctxs = Subs + 1;  // own way of each set and shared pair
  localparam int unsigned PairSel = Subs;

  tat_t            res_ta_q;
  tat_t            res_tb_q;
  logic            diff_load;
  logic            res_above_a;
  logic            res_above_b;
  tat_t [Subs-1:0] own_ta;
  tat_t [Subs-1:0] own_tb;
  logic [Ctxs-1:0] ctx_byp;
  tat_t [Ctxs-1:0] ctx_ta;
  tat_t [Ctxs-1:0] ctx_tb;
  tat_t res_d_a, res_d_b;
  tat_t [ Ctxs-1:0] tat_a_q;
  tat_t [ Ctxs-1:0] tat_b_q;
  tat_t [ Ctxs-1:0] d_a_q;
  tat_t [ Ctxs-1:0] d_b_q;
  logic             pair_above_a_q;
  logic             pair_above_b_q;
  logic [Cands-1:0] above_a_q;  // d(TAT, now) > 0 of each way
  logic [Cands-1:0] above_b_q;

  // d(tat, now) > 0. The sign of the difference is the top bits and the
  // borrow out of the bits below them. That borrow is formed from two half
  // compares, because now_q drives 26 of these and one 45-bit chain with that
  // load misses the cycle. The zero test runs on the operands beside it.
  localparam int unsigned HalfW = (KP_TAT_W - 1) / 2;

  function automatic logic later(tat_t tat, tat_t now);
    logic low_less, high_less, high_equal, borrow;
    low_less   = tat[HalfW-1:0] < now[HalfW-1:0];
    high_less  = tat[KP_TAT_W-2:HalfW] < now[KP_TAT_W-2:HalfW];
    high_equal = tat[KP_TAT_W-2:HalfW] == now[KP_TAT_W-2:HalfW];
    borrow     = high_less || (high_equal && low_less);
    return !(tat[KP_TAT_W-1] ^ now[KP_TAT_W-1] ^ borrow) && tat != now;
  endfunction

  assign diff_load   = phase_q == 2'd2 && uses_table;
  assign res_d_a     = res_ta_q - now_q;
  assign res_d_b     = res_tb_q - now_q;
  assign res_above_a = later(res_ta_q, now_q);
  assign res_above_b = later(res_tb_q, now_q);

  always_comb begin
    for (int t = 0; t < Subs; t++) begin
      own_ta[t]  = '0;
      own_tb[t]  = '0;
      ctx_byp[t] = |(view_own_q[t*Ways+:Ways] & view_byp_q[t*Ways+:Ways]);
      for (int w = 0; w < Ways; w++) begin
        own_ta[t] = own_ta[t] | (view_ta_q[t*Ways+w] & {KP_TAT_W{view_own_q[t*Ways+w]}});
        own_tb[t] = own_tb[t] | (view_tb_q[t*Ways+w] & {KP_TAT_W{view_own_q[t*Ways+w]}});
      end
      ctx_ta[t] = own_ta[t];
      ctx_tb[t] = own_tb[t];
    end
    ctx_byp[PairSel] = pair_byp_q;
    ctx_ta[PairSel]  = pair_ta_q;
    ctx_tb[PairSel]  = pair_tb_q;
  end

  always_ff @(posedge clk_i) begin
    if (diff_load) begin
      for (int c = 0; c < Ctxs; c++) begin
        tat_a_q[c] <= ctx_byp[c] ? res_ta_q : ctx_ta[c];
        tat_b_q[c] <= ctx_byp[c] ? res_tb_q : ctx_tb[c];
        d_a_q[c]   <= ctx_byp[c] ? res_d_a : ctx_ta[c] - now_q;
        d_b_q[c]   <= ctx_byp[c] ? res_d_b : ctx_tb[c] - now_q;
      end
      pair_above_a_q <= pair_byp_q ? res_above_a : later(pair_ta_q, now_q);
      pair_above_b_q <= pair_byp_q ? res_above_b : later(pair_tb_q, now_q);
      for (int c = 0; c < Cands; c++) begin
        above_a_q[c] <= view_byp_q[c] ? res_above_a : later(view_ta_q[c], now_q);
        above_b_q[c] <= view_byp_q[c] ? res_above_b : later(view_tb_q[c], now_q);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LOOKUP (c3)
  // ---------------------------------------------------------------------------
  logic             look_live_q;  // a table op is at c3
  logic [Cands-1:0] way_idle;  // valid and not busy
  logic [ Ctxs-1:0] ctx_above_a;
  logic [ Ctxs-1:0] ctx_above_b;
  logic [ WayW-1:0] hit_way;
  logic [ SubW-1:0] hit_sub;
  logic [ SubW-1:0] pick_sub;
  logic [ WayW-1:0] pick_way;
  logic any_hit, all_busy;
  logic [Ctxs-1:0] conf_a;  // d <= tolerance
  logic [Ctxs-1:0] conf_b;
  tat_t [Ctxs-1:0] sum_a;
  tat_t [Ctxs-1:0] sum_b;
  logic [KP_TAT_W:0] lim_a, lim_b;

  assign lim_a = (KP_TAT_W + 1)'({op0_q.tol_a, KP_FRAC_W'(0)});
  assign lim_b = (KP_TAT_W + 1)'({op0_q.tol_b, KP_FRAC_W'(0)});

  for (genvar c = 0; c < Ctxs; c++) begin : g_compare
    assign conf_a[c] = $signed({d_a_q[c][KP_TAT_W-1], d_a_q[c]}) <= $signed(lim_a);
    assign conf_b[c] = $signed({d_b_q[c][KP_TAT_W-1], d_b_q[c]}) <= $signed(lim_b);
    assign sum_a[c]  = tat_a_q[c] + tat_t'(op0_q.inc_a);
    assign sum_b[c]  = tat_b_q[c] + tat_t'(op0_q.inc_b);
  end

  kt_pol_choose #(
      .Ways(Ways)
  ) u_choose (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .check_i   (look_live_q && op0_q.kind == KIND_PKT && op0_q.keyed),
    .valid_i   (view_valid_q),
    .own_i     (view_own_q),
    .above_a_i (above_a_q),
    .above_b_i (above_b_q),
    .any_hit_o (any_hit),
    .hit_sub_o (hit_sub),
    .hit_way_o (hit_way),
    .all_busy_o(all_busy),
    .pick_sub_o(pick_sub),
    .pick_way_o(pick_way),
    .idle_o    (way_idle)
  );

  always_comb begin
    for (int t = 0; t < Subs; t++) begin
      ctx_above_a[t] = |(view_own_q[t*Ways+:Ways] & above_a_q[t*Ways+:Ways]);
      ctx_above_b[t] = |(view_own_q[t*Ways+:Ways] & above_b_q[t*Ways+:Ways]);
    end
    ctx_above_a[PairSel] = pair_above_a_q;
    ctx_above_b[PairSel] = pair_above_b_q;
  end

  // Chosen context for the meter
  typedef struct packed {
    logic above;
    logic conf;
    tat_t tat;
    tat_t sum;
    logic [KP_DELAY_W-1:0] delay;  // d(TAT, now) in whole ns
  } meter_in_t;

  logic             look_en;
  logic             look_pkt;
  logic             use_pair;
  logic             fresh;
  logic             scrub_way;
  logic             scrub_pair;
  logic [ SubW-1:0] look_sub;
  logic [ WayW-1:0] look_way;
  logic [ Ctxs-1:0] sel;
  logic [Cands-1:0] visit;
  meter_in_t mtr_a_d, mtr_b_d, mtr_b_q;
  /* verilator lint_off UNUSEDSIGNAL */
  meter_in_t mtr_a_q;  // meter A never paces, so its difference is not used
  /* verilator lint_on UNUSEDSIGNAL */
  op_t       look_op;

  assign look_en  = phase_q == 2'd0 && op0_q.kind != KIND_NONE;
  assign look_pkt = op0_q.kind == KIND_PKT && op0_q.metered;
  assign visit    = Cands'(1) << (int'(op0_q.sub) * Ways + int'(op0_q.way));

  always_comb begin
    use_pair   = 1'b0;
    fresh      = 1'b0;
    look_sub   = op0_q.sub;
    look_way   = op0_q.way;
    scrub_way  = 1'b0;
    scrub_pair = 1'b0;
    if (op0_q.kind == KIND_SCRUB) begin
      scrub_way  = |(visit & way_idle);
      scrub_pair = pair_valid_q && !pair_above_a_q && !pair_above_b_q;
    end else if (look_pkt) begin
      if (!op0_q.keyed || (!any_hit && all_busy)) begin
        use_pair = 1'b1;
        fresh    = !pair_valid_q;
      end else if (any_hit) begin
        look_sub = hit_sub;
        look_way = hit_way;
      end else begin
        look_sub = pick_sub;
        look_way = pick_way;
        fresh    = 1'b1;
      end
    end
  end

  assign sel = use_pair ? Ctxs'(1) << PairSel : Ctxs'(1) << hit_sub;

  always_comb begin
    mtr_a_d      = '0;
    mtr_b_d      = '0;
    mtr_a_d.conf = 1'b1;
    mtr_b_d.conf = 1'b1;
    for (int c = 0; c < Ctxs; c++) begin
      if (!fresh && sel[c]) begin
        mtr_a_d.above = ctx_above_a[c];
        mtr_a_d.conf  = conf_a[c];
        mtr_a_d.tat   = tat_a_q[c];
        mtr_a_d.sum   = sum_a[c];
        mtr_a_d.delay = d_a_q[c][DiffW-1:KP_FRAC_W];
        mtr_b_d.above = ctx_above_b[c];
        mtr_b_d.conf  = conf_b[c];
        mtr_b_d.tat   = tat_b_q[c];
        mtr_b_d.sum   = sum_b[c];
        mtr_b_d.delay = d_b_q[c][DiffW-1:KP_FRAC_W];
      end
    end
  end

  always_comb begin
    look_op          = op0_q;
    look_op.sub      = look_sub;
    look_op.way      = look_way;
    look_op.use_pair = use_pair;
    look_op.wr_way   = (look_pkt && !use_pair) || scrub_way;
    look_op.wr_pair  = (look_pkt && use_pair) || scrub_pair;
  end

  always_ff @(posedge clk_i) begin
    if (look_en) begin
      mtr_a_q <= mtr_a_d;
      mtr_b_q <= mtr_b_d;
    end
  end

  // ---------------------------------------------------------------------------
  // IN-FLIGHT RECORDS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op0_q <= '0;
      op1_q <= '0;
    end else if (phase_q == 2'd0) begin
      op0_q <= issue_op;
      op1_q <= look_op;
    end
  end

  // ---------------------------------------------------------------------------
  // METERING (c4)
  // ---------------------------------------------------------------------------
  logic                        meter_en;
  logic                        drop_red;
  logic                        drop_pace;
  kp_colour_e                  colour;
  tat_t                        new_ta;
  tat_t                        new_tb;
  logic       [KP_DELAY_W-1:0] delay;

  assign meter_en = phase_q == 2'd1 && op1_q.kind == KIND_PKT;

  kt_pol_meter u_meter (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .a_en_i     (op1_q.a_en),
    .b_police_i (op1_q.b_police),
    .b_pace_i   (op1_q.b_pace),
    .red_drop_i (op1_q.red_drop),
    .now_i      (op1_q.now),
    .now_inc_a_i(now_inc_a_q),
    .now_inc_b_i(now_inc_b_q),
    .a_above_i  (mtr_a_q.above),
    .a_conf_i   (mtr_a_q.conf),
    .a_tat_i    (mtr_a_q.tat),
    .a_sum_i    (mtr_a_q.sum),
    .b_above_i  (mtr_b_q.above),
    .b_conf_i   (mtr_b_q.conf),
    .b_tat_i    (mtr_b_q.tat),
    .b_sum_i    (mtr_b_q.sum),
    .b_delay_i  (mtr_b_q.delay),
    .colour_o   (colour),
    .drop_red_o (drop_red),
    .drop_pace_o(drop_pace),
    .delay_o    (delay),
    .tat_a_o    (new_ta),
    .tat_b_o    (new_tb)
  );

  // Result, shared pairs and output record
  kp_pvd_t pvd_d, pvd_q;
  logic push_q;
  logic wb_we_q;
  logic wb_valid_q;
  kp_evt_t evt_d, evt_q;

  always_comb begin
    pvd_d           = '0;
    pvd_d.vrd       = op1_q.vrd;
    pvd_d.len       = op1_q.len;
    pvd_d.len_sat   = op1_q.len_sat;
    pvd_d.not_keyed = !op1_q.keyed;
    if (op1_q.metered) begin
      pvd_d.result.colour    = colour;
      pvd_d.result.drop      = drop_red || drop_pace;
      pvd_d.result.cause     = drop_red ? KP_DROP_RED : (drop_pace ? KP_DROP_PACE : KP_DROP_NONE);
      pvd_d.result.a_applied = op1_q.a_en;
      pvd_d.result.b_applied = op1_q.b_police || op1_q.b_pace;
      pvd_d.result.pacer     = op1_q.b_pace;
      pvd_d.shared           = op1_q.use_pair;
      pvd_d.delay            = delay;
    end else begin
      pvd_d.result.colour = KP_GREEN;
      pvd_d.result.cause  = KP_DROP_NONE;
    end
  end

  always_comb begin
    evt_d           = '0;
    evt_d.time_step = step_q;
    if (meter_en) begin
      evt_d.drop_red  = op1_q.metered && drop_red;
      evt_d.drop_pace = op1_q.metered && drop_pace;
      evt_d.shared    = op1_q.metered && op1_q.use_pair;
      evt_d.unmetered = !op1_q.metered;
      evt_d.not_keyed = !op1_q.keyed;
      evt_d.len_sat   = op1_q.len_sat;
    end
    if (phase_q == 2'd1 && op1_q.kind == KIND_SCRUB) begin
      evt_d.scrub_inv = {op1_q.wr_pair, op1_q.wr_way};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q        <= 1'b0;
      wb_we_q       <= 1'b0;
      evt_q         <= '0;
      pairs_valid_q <= '0;
    end else begin
      push_q  <= meter_en;
      wb_we_q <= phase_q == 2'd1 && op1_q.wr_way;
      evt_q   <= evt_d;
      if (state_q == ST_SWEEP) begin
        pairs_valid_q <= '0;
      end else if (phase_q == 2'd1 && op1_q.wr_pair) begin
        pairs_valid_q[op1_q.pair] <= op1_q.kind == KIND_PKT;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (meter_en) begin
      pvd_q <= pvd_d;
    end
    if (meter_en && op1_q.metered) begin
      res_ta_q <= new_ta;
      res_tb_q <= new_tb;
    end
    if (phase_q == 2'd1) begin
      wb_valid_q <= op1_q.kind == KIND_PKT;
    end
    if (meter_en && op1_q.wr_pair) begin
      pairs_ta_q[op1_q.pair] <= new_ta;
      pairs_tb_q[op1_q.pair] <= new_tb;
    end
  end

  assign out_push_o = push_q;
  assign out_pvd_o  = pvd_q;
  assign evt_o      = evt_q;

  // ---------------------------------------------------------------------------
  // WRITEBACK (c5) AND SWEEP
  // ---------------------------------------------------------------------------
  kp_entry_t wb_entry;

  always_comb begin
    wb_entry       = '0;
    wb_entry.valid = wb_valid_q;
    if (wb_valid_q) begin
      wb_entry.tag   = op1_q.tag;
      wb_entry.tat_a = res_ta_q;
      wb_entry.tat_b = res_tb_q;
    end
  end

  // The sweep clears one set index in both sub-tables per cycle
  always_comb begin
    tbl_wr_o                 = wb_we_q || state_q == ST_SWEEP;
    tbl_wr_set_o             = op1_q.set[op1_q.sub];
    tbl_wr_ways_o            = '0;
    tbl_wr_ways_o[op1_q.sub] = Ways'(1) << op1_q.way;
    tbl_entries_o            = {Ways{wb_entry}};
    if (state_q == ST_SWEEP) begin
      tbl_wr_set_o  = sweep_q;
      tbl_wr_ways_o = '1;
      tbl_entries_o = '0;
    end
  end

  // ---------------------------------------------------------------------------
  // DRAIN
  // ---------------------------------------------------------------------------
  assign drained = join_empty_i && !held_valid_i && !op_valid_i && op0_q.kind == KIND_NONE
                   && op1_q.kind == KIND_NONE && !push_q && !wb_we_q;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [OutW-1:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= '0;
      look_live_q <= 1'b0;
    end else begin
      owed_q      <= owed_q + OutW'(pkt_issue) - OutW'(push_q);
      look_live_q <= diff_load;
    end
  end

  `KT_ASSERT_ALWAYS(issue_phase, !(pkt_issue || scrub_issue) || phase_q == 2'd0)
  `KT_ASSERT_ALWAYS(one_op_per_slot, !(pkt_issue && scrub_issue))
  `KT_ASSERT_ALWAYS(no_issue_in_sweep, !(pkt_issue || scrub_issue) || state_q != ST_SWEEP)
  `KT_ASSERT_ALWAYS(issue_with_credit, !pkt_issue || out_credit_i)
  `KT_ASSERT_ALWAYS(ready_with_valid, !op_ready_o || op_valid_i)
  `KT_ASSERT_ALWAYS(credits_bounded, owed_q <= OutW'(KP_OUT_DEPTH))
  `KT_ASSERT_ALWAYS(push_owed, !push_q || owed_q != '0)
  `KT_ASSERT_ALWAYS(wb_phase, !wb_we_q || phase_q == 2'd2)
  `KT_ASSERT_ALWAYS(no_wb_in_sweep, !wb_we_q || state_q != ST_SWEEP)
  `KT_ASSERT_ALWAYS(no_table_write_phase0, !tbl_wr_o || phase_q != 2'd0 || state_q == ST_SWEEP)
  `KT_ASSERT_ALWAYS(push_phase, !push_q || phase_q == 2'd2)
  // Keys that share one candidate set and the tag can hold a way in both
  // sets, so the rule holds per set
  logic [Subs-1:0][Ways-1:0] set_hits;

  assign set_hits = view_valid_q & view_match_q;

  for (genvar t = 0; t < Subs; t++) begin : g_one_way
    `KT_ASSERT_ALWAYS(one_way_per_set,
                      !(look_live_q && op0_q.kind == KIND_PKT && op0_q.keyed)
                                       || (set_hits[t] & (set_hits[t] - 1'b1)) == '0)
  end
  `KT_ASSERT_ALWAYS(scrub_only_in_run, !scrub_issue || running)
  `KT_ASSERT_KNOWN(ctrl_known, {op_ready_o, out_reserve_o, out_push_o, tbl_rd_o, tbl_wr_o,
                                hold_first_o, hold_rate_o, init_done_o, step_busy_o})
  `KT_ASSERT(result_known, out_push_o |-> !$isunknown(out_pvd_o))

  `KT_COVER(hit_bypassed,
            look_live_q && op0_q.kind == KIND_PKT && op0_q.keyed && |(view_own_q & view_byp_q))
  `KT_COVER(pair_bypassed, look_live_q && pair_byp_q)
  `KT_COVER(shared_on_full_set, meter_en && op1_q.keyed && op1_q.use_pair)
  `KT_COVER(scrub_clears_way, phase_q == 2'd1 && op1_q.kind == KIND_SCRUB && op1_q.wr_way)
  `KT_COVER(forced_scrub, scrub_forced && op_valid_i && slot_open)

endmodule
