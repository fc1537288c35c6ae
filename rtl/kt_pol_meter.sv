// Colour, drop and TAT update of one packet on its chosen context.
`include "kt_assert.svh"

module kt_pol_meter
  import kt_pol_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Class
  input logic a_en_i,
  input logic b_police_i,  // meter B as a peak policer
  input logic b_pace_i,    // meter B as a pacer
  input logic red_drop_i,

  // Packet time, alone and with each increment
  input logic [KP_TAT_W-1:0] now_i,
  input logic [KP_TAT_W-1:0] now_inc_a_i,
  input logic [KP_TAT_W-1:0] now_inc_b_i,

  // Context, compared at c3: d(TAT, now) > 0, d(TAT, now) <= tolerance,
  // the TAT, TAT + inc and d(TAT, now) in whole ns
  input logic                  a_above_i,
  input logic                  a_conf_i,
  input logic [  KP_TAT_W-1:0] a_tat_i,
  input logic [  KP_TAT_W-1:0] a_sum_i,
  input logic                  b_above_i,
  input logic                  b_conf_i,
  input logic [  KP_TAT_W-1:0] b_tat_i,
  input logic [  KP_TAT_W-1:0] b_sum_i,
  input logic [KP_DELAY_W-1:0] b_delay_i,

  // Result
  output kp_colour_e                  colour_o,
  output logic                        drop_red_o,
  output logic                        drop_pace_o,
  output logic       [KP_DELAY_W-1:0] delay_o,
  output logic       [  KP_TAT_W-1:0] tat_a_o,
  output logic       [  KP_TAT_W-1:0] tat_b_o
);

  // ---------------------------------------------------------------------------
  // COLOUR AND DROP
  // ---------------------------------------------------------------------------
  logic green, yellow, red;
  logic drop;
  logic update_a, update_b;

  always_comb begin
    if (a_en_i && b_police_i) begin
      red    = !b_conf_i;
      yellow = b_conf_i && !a_conf_i;
    end else if (a_en_i) begin
      red    = !a_conf_i;
      yellow = 1'b0;
    end else if (b_police_i) begin
      red    = !b_conf_i;
      yellow = 1'b0;
    end else begin
      red    = 1'b0;
      yellow = 1'b0;
    end
    green       = !red && !yellow;
    drop_red_o  = red && red_drop_i;
    drop_pace_o = b_pace_i && !drop_red_o && !b_conf_i;
    drop        = drop_red_o || drop_pace_o;
    update_a    = !drop && a_en_i && green;
    update_b    = !drop && (b_pace_i || (b_police_i && !red));
  end

  assign colour_o = red ? KP_RED : (yellow ? KP_YELLOW : KP_GREEN);

  // ---------------------------------------------------------------------------
  // TATS AND DELAY
  // ---------------------------------------------------------------------------
  // max(TAT, now) + inc for an updated meter, max(TAT, now) otherwise
  always_comb begin
    if (update_a) begin
      tat_a_o = a_above_i ? a_sum_i : now_inc_a_i;
    end else begin
      tat_a_o = a_above_i ? a_tat_i : now_i;
    end
    if (update_b) begin
      tat_b_o = b_above_i ? b_sum_i : now_inc_b_i;
    end else begin
      tat_b_o = b_above_i ? b_tat_i : now_i;
    end
  end

  assign delay_o = (b_pace_i && !drop && b_above_i) ? b_delay_i : '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_ALWAYS(one_b_role, !(b_police_i && b_pace_i))
  `KT_ASSERT_ALWAYS(one_cause, !(drop_red_o && drop_pace_o))

endmodule
