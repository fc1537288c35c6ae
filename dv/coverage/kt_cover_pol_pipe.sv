// Cover points of the policer pipeline: lookup outcome, metering, bypass, scrubbing and time steps.
`include "kt_assert.svh"

module kt_cover_pol_pipe
  import kt_pol_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        look_i,          // metered packet at c3
    input logic        keyed_i,
    input logic        any_hit_i,
    input logic        hit_sub_i,       // the hit is in sub-table 1
    input logic        pick_sub_i,      // a miss would insert into sub-table 1
    input logic        tie_i,           // both candidate sets have as many busy ways
    input logic        pick_free_i,     // the chosen set has an invalid way
    input logic        all_busy_i,      // all twelve ways hold debt
    input logic        byp_hit_i,       // the hit way was bypassed from the older op
    input logic        byp_other_i,     // a way was bypassed and another one chosen
    input logic        byp_one_set_i,   // the older op shares only one candidate set
    input logic        meter_i,         // metering at c4
    input logic        metered_i,
    input kp_colour_e  colour_i,
    input logic        drop_red_i,
    input logic        drop_pace_i,
    input logic        pace_i,
    input logic        delay_i,         // pace delay above zero
    input logic        scrub_i,         // scrub visit at c4
    input logic        scrub_way_i,
    input logic        scrub_sub_i,     // the visit is in sub-table 1
    input logic        scrub_pair_i,
    input logic        slot_i,          // issue cycle out of the sweep
    input logic        running_i,
    input logic        op_valid_i,
    input logic        credit_i,
    input logic        forced_i,
    input logic [63:0] time_i,
    input logic        pkt_issue_i,
    input logic        drain_i,
    input logic        sweep_i,
    input logic        sweep_last_i,
    input logic        init_done_i
);

  logic metered, lookup;

  assign metered = meter_i && metered_i;
  assign lookup  = look_i && keyed_i;

  logic miss;

  assign miss = lookup && !any_hit_i && !all_busy_i;

  // LOOKUP
  `KT_COVER(hit_sub0, lookup && any_hit_i && !hit_sub_i)
  `KT_COVER(hit_sub1, lookup && any_hit_i && hit_sub_i)
  `KT_COVER(insert_invalid, miss && pick_free_i)
  `KT_COVER(replace_idle, miss && !pick_free_i)
  `KT_COVER(insert_sub0_fewer, miss && !pick_sub_i && !tie_i)
  `KT_COVER(insert_sub0_tie, miss && tie_i)
  `KT_COVER(insert_sub1, miss && pick_sub_i)
  `KT_COVER(shared_twelve_busy, lookup && !any_hit_i && all_busy_i)
  `KT_COVER(shared_not_keyed, look_i && !keyed_i)
  `KT_COVER(unmetered, meter_i && !metered_i)

  // BYPASS FROM THE OLDER OP
  `KT_COVER(bypass_same_flow, lookup && byp_hit_i)
  `KT_COVER(bypass_other_way, lookup && byp_other_i)
  `KT_COVER(bypass_one_shared_set, lookup && byp_one_set_i)

  // COLOUR, DROP AND DELAY
  `KT_COVER(green, metered && colour_i == KP_GREEN)
  `KT_COVER(yellow, metered && colour_i == KP_YELLOW)
  `KT_COVER(red, metered && colour_i == KP_RED)
  `KT_COVER(red_drop, metered && drop_red_i)
  `KT_COVER(pace_overflow, metered && drop_pace_i)
  `KT_COVER(pace_delay, metered && pace_i && delay_i)

  // SCRUBBING
  `KT_COVER(scrub_way_sub0, scrub_i && scrub_way_i && !scrub_sub_i)
  `KT_COVER(scrub_way_sub1, scrub_i && scrub_way_i && scrub_sub_i)
  `KT_COVER(scrub_pair, scrub_i && scrub_pair_i)
  `KT_COVER(scrub_forced, slot_i && forced_i && op_valid_i && credit_i)
  `KT_COVER(credit_starved, slot_i && running_i && op_valid_i && !credit_i)

  // TIME STEPS AND SWEEPS
  localparam logic [64:0] StepMax = 65'(1) << KP_STEP_LOG2;

  logic [63:0] time_q;
  logic        time_valid_q;
  logic        sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_valid_q <= 1'b0;
    end else begin
      time_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    time_q  <= time_i;
    sweep_q <= sweep_i && init_done_i;
  end

  `KT_COVER(step_forward, time_valid_q && {1'b0, time_i} > {1'b0, time_q} + StepMax)
  `KT_COVER(step_backward, time_valid_q && time_i < time_q)
  `KT_COVER(step_drain_metering, drain_i && pkt_issue_i)
  `KT_COVER(step_sweep, sweep_i && init_done_i)
  `KT_COVER(step_resume, sweep_q && !sweep_i)
  `KT_COVER(reset_sweep_done, sweep_i && !init_done_i && sweep_last_i)

endmodule
