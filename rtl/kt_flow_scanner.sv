// Flow table scanner: reset sweep, aging walk and flush walk.
`include "kt_assert.svh"

module kt_flow_scanner
  import kt_pkg::*;
#(
  parameter  int unsigned Sets = KT_SETS,
  parameter  int unsigned Ways = KT_WAYS,
  localparam int unsigned SetW = $clog2(Sets),
  localparam int unsigned WayW = $clog2(Ways)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [KT_TIME_W-1:0] age_interval_i,
  input  logic                 flush_i,
  output logic                 flush_busy_o,
  output logic                 init_done_o,

  // Reset sweep, one set per cycle
  output logic            sweep_o,
  output logic [SetW-1:0] sweep_set_o,

  // Slot arbitration
  input  logic                   slot_i,       // issue cycle of a slot
  input  logic                   pkt_issue_i,
  output logic                   req_o,
  output logic                   owed_o,
  output kt_op_kind_e            kind_o,
  output logic        [SetW-1:0] set_o,
  output logic        [WayW-1:0] way_o,
  output logic                   last_o,       // final pair of a flush walk
  input  logic                   grant_i,
  input  logic                   flush_done_i
);

  localparam int unsigned PairW = SetW + WayW;
  localparam int unsigned RunW = $clog2(KT_FORCE_SCAN + 1);
  localparam logic [PairW-1:0] LastPair = '1;

  // ---------------------------------------------------------------------------
  // RESET SWEEP
  // ---------------------------------------------------------------------------
  logic sweep_d, sweep_q;
  logic [SetW-1:0] sweep_set_d, sweep_set_q;

  always_comb begin
    sweep_d     = sweep_q;
    sweep_set_d = sweep_set_q;
    if (sweep_q) begin
      sweep_set_d = sweep_set_q + 1'b1;
      if (sweep_set_q == SetW'(Sets - 1)) begin
        sweep_d = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_set_q <= '0;
    end else begin
      sweep_q     <= sweep_d;
      sweep_set_q <= sweep_set_d;
    end
  end

  assign sweep_o     = sweep_q;
  assign sweep_set_o = sweep_set_q;
  assign init_done_o = !sweep_q;

  // ---------------------------------------------------------------------------
  // AGING TIMER
  // ---------------------------------------------------------------------------
  // The count restarts at one on expiry, so requests come age_interval_i
  // cycles apart. A request not yet served is held, never queued twice.
  logic [KT_TIME_W-1:0] age_count_d, age_count_q;
  logic age_pend_d, age_pend_q;
  logic age_expire;

  assign age_expire = (age_interval_i != '0) && (age_count_q >= age_interval_i);

  always_comb begin
    age_count_d = age_count_q + 1'b1;
    age_pend_d  = age_pend_q;
    if (grant_i && kind_o == OP_AGE) begin
      age_pend_d = 1'b0;
    end
    if (age_interval_i == '0) begin
      age_count_d = '0;
      age_pend_d  = 1'b0;
    end else if (age_expire) begin
      age_count_d = KT_TIME_W'(1);
      age_pend_d  = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_count_q <= '0;
      age_pend_q  <= 1'b0;
    end else begin
      age_count_q <= age_count_d;
      age_pend_q  <= age_pend_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WALK POINTERS
  // ---------------------------------------------------------------------------
  logic [PairW-1:0] age_pair_d, age_pair_q;
  logic [PairW-1:0] flush_pair_d, flush_pair_q;
  logic flush_active_d, flush_active_q;
  logic flush_busy_d, flush_busy_q;

  always_comb begin
    age_pair_d     = age_pair_q;
    flush_pair_d   = flush_pair_q;
    flush_active_d = flush_active_q;
    flush_busy_d   = flush_busy_q;

    if (grant_i && kind_o == OP_AGE) begin
      age_pair_d = age_pair_q + 1'b1;
    end

    if (grant_i && kind_o == OP_FLUSH) begin
      flush_pair_d = flush_pair_q + 1'b1;
      if (flush_pair_q == LastPair) begin
        flush_active_d = 1'b0;
      end
    end

    if (flush_done_i) begin
      flush_busy_d = 1'b0;
    end

    // A flush request while a flush runs is ignored
    if (flush_i && !flush_busy_q) begin
      flush_busy_d   = 1'b1;
      flush_active_d = 1'b1;
      flush_pair_d   = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_pair_q     <= '0;
      flush_pair_q   <= '0;
      flush_active_q <= 1'b0;
      flush_busy_q   <= 1'b0;
    end else begin
      age_pair_q     <= age_pair_d;
      flush_pair_q   <= flush_pair_d;
      flush_active_q <= flush_active_d;
      flush_busy_q   <= flush_busy_d;
    end
  end

  assign flush_busy_o = flush_busy_q;

  // ---------------------------------------------------------------------------
  // REQUEST
  // ---------------------------------------------------------------------------
  // Aging waits while a flush is busy because both walk the same pairs.
  logic [PairW-1:0] pair;

  assign req_o  = !sweep_q && (flush_active_q || (age_pend_q && !flush_busy_q));
  assign kind_o = flush_active_q ? OP_FLUSH : OP_AGE;
  assign pair   = flush_active_q ? flush_pair_q : age_pair_q;
  assign set_o  = pair[PairW-1:WayW];
  assign way_o  = pair[WayW-1:0];
  assign last_o = flush_active_q && (flush_pair_q == LastPair);

  // ---------------------------------------------------------------------------
  // FORCED SLOT
  // ---------------------------------------------------------------------------
  logic [RunW-1:0] run_d, run_q;

  // Counts packet slots since the last scanner op. An empty slot does not
  // restart the count, because the scanner may have been unable to use it
  // (no export credit), and restarting would let packets starve a flush.
  always_comb begin
    run_d = run_q;
    if (slot_i) begin
      if (grant_i) begin
        run_d = '0;
      end else if (pkt_issue_i && run_q != RunW'(KT_FORCE_SCAN)) begin
        run_d = run_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
    end else begin
      run_q <= run_d;
    end
  end

  assign owed_o = req_o && (run_q == RunW'(KT_FORCE_SCAN));

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_ALWAYS(grant_requested, !grant_i || (req_o && slot_i))
  `KT_ASSERT_ALWAYS(grant_not_with_packet, !(grant_i && pkt_issue_i))
  `KT_ASSERT_ALWAYS(owed_honoured, !(slot_i && owed_o && pkt_issue_i))
  `KT_ASSERT_ALWAYS(active_in_busy, !flush_active_q || flush_busy_q)
  `KT_ASSERT_KNOWN(ctrl_known, {req_o, owed_o, flush_busy_o, init_done_o, sweep_o})
  `KT_COVER(forced_slot, slot_i && owed_o && grant_i)

  if (Ways < 2 || (1 << WayW) != Ways || Sets < 2 || (1 << SetW) != Sets) begin : g_bad_geometry
    $error("Sets and Ways must be powers of two, two or more");
  end

endmodule
