// Way choice of a policer lookup over the ways of both candidate sets.
`include "kt_assert.svh"

module kt_pol_choose
  import kt_pol_pkg::*;
#(
  parameter  int unsigned Ways  = KP_WAYS,
  localparam int unsigned WayW  = $clog2(Ways),
  localparam int unsigned Cands = KP_SUBS * Ways
) (
  input logic clk_i,
  input logic rst_ni,

  // Ways of both candidate sets, way c of sub-table c / Ways at bit c
  input logic [Cands-1:0] valid_i,
  input logic [Cands-1:0] hit_i,      // the hit way, if any
  input logic [Cands-1:0] above_a_i,  // d(TAT_A, now) > 0
  input logic [Cands-1:0] above_b_i,

  // Hit
  output logic                any_hit_o,
  output logic [KP_SUB_W-1:0] hit_sub_o,
  output logic [    WayW-1:0] hit_way_o,

  // Insertion
  output logic                all_busy_o,
  output logic [KP_SUB_W-1:0] pick_sub_o,
  output logic [    WayW-1:0] pick_way_o,
  output logic [   Cands-1:0] idle_o       // valid and not busy
);

  localparam int unsigned CountW = $clog2(Ways + 1);

  // ---------------------------------------------------------------------------
  // HIT
  // ---------------------------------------------------------------------------
  assign any_hit_o = |hit_i;

  always_comb begin
    hit_sub_o = '0;
    hit_way_o = '0;
    for (int c = 0; c < Cands; c++) begin
      if (hit_i[c]) begin
        hit_sub_o = KP_SUB_W'(c / Ways);
        hit_way_o = WayW'(c % Ways);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BUSY COUNTS AND FREE WAYS
  // ---------------------------------------------------------------------------
  logic [  Cands-1:0]             busy;
  logic [KP_SUBS-1:0]             sub_free;
  logic [KP_SUBS-1:0][  WayW-1:0] free_way;
  logic [KP_SUBS-1:0][  WayW-1:0] idle_way;
  logic [KP_SUBS-1:0][CountW-1:0] busy_count;

  assign busy       = valid_i & (above_a_i | above_b_i);
  assign idle_o     = valid_i & ~busy;
  assign all_busy_o = &busy;

  always_comb begin
    for (int t = 0; t < KP_SUBS; t++) begin
      busy_count[t] = '0;
      free_way[t]   = '0;
      idle_way[t]   = '0;
      sub_free[t]   = 1'b0;
      for (int w = Ways - 1; w >= 0; w--) begin
        busy_count[t] = busy_count[t] + CountW'(busy[t*Ways+w]);
        if (!valid_i[t*Ways+w]) begin
          free_way[t] = WayW'(w);
          sub_free[t] = 1'b1;
        end
        if (idle_o[t*Ways+w]) begin
          idle_way[t] = WayW'(w);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SET AND WAY
  // ---------------------------------------------------------------------------
  // Fewer busy ways wins, sub-table 0 on a tie
  assign pick_sub_o = KP_SUB_W'(busy_count[1] < busy_count[0]);
  assign pick_way_o = sub_free[pick_sub_o] ? free_way[pick_sub_o] : idle_way[pick_sub_o];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_ALWAYS(two_sub_tables, KP_SUBS == 2)
  `KT_ASSERT_ALWAYS(pick_has_room, all_busy_o || busy_count[pick_sub_o] != CountW'(Ways))
  `KT_ASSERT_ALWAYS(pick_not_busy, all_busy_o || !busy[int'(pick_sub_o)*Ways+int'(pick_way_o)])

endmodule
