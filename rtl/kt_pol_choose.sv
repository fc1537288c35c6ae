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
  input logic check_i, // a lookup is at c3, for the assertions only

  // Ways of both candidate sets, way c of sub-table c / Ways at bit c
  input logic [Cands-1:0] valid_i,
  input logic [Cands-1:0] own_i,      // valid with the op's tag, at most one per set
  input logic [Cands-1:0] above_a_i,  // d(TAT_A, now) > 0
  input logic [Cands-1:0] above_b_i,

  // Hit, the own way of a set when it is busy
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
  // BUSY COUNTS AND FREE WAYS
  // ---------------------------------------------------------------------------
  logic [  Cands-1:0]             busy;
  logic [  Cands-1:0]             hit;
  logic [KP_SUBS-1:0]             sub_hit;
  logic [KP_SUBS-1:0]             sub_own;
  logic [KP_SUBS-1:0]             sub_free;
  logic [KP_SUBS-1:0][  WayW-1:0] own_way;
  logic [KP_SUBS-1:0][  WayW-1:0] free_way;
  logic [KP_SUBS-1:0][  WayW-1:0] idle_way;
  logic [KP_SUBS-1:0][CountW-1:0] busy_count;

  assign busy       = valid_i & (above_a_i | above_b_i);
  assign hit        = own_i & busy;
  assign idle_o     = valid_i & ~busy;
  assign all_busy_o = &busy;

  always_comb begin
    for (int t = 0; t < KP_SUBS; t++) begin
      busy_count[t] = '0;
      own_way[t]    = '0;
      free_way[t]   = '0;
      idle_way[t]   = '0;
      sub_hit[t]    = |hit[t*Ways+:Ways];
      sub_own[t]    = |own_i[t*Ways+:Ways];
      sub_free[t]   = 1'b0;
      for (int w = Ways - 1; w >= 0; w--) begin
        busy_count[t] = busy_count[t] + CountW'(busy[t*Ways+w]);
        if (own_i[t*Ways+w]) begin
          own_way[t] = WayW'(w);
        end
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
  // HIT
  // ---------------------------------------------------------------------------
  assign any_hit_o  = |sub_hit;
  assign hit_sub_o  = KP_SUB_W'(!sub_hit[0]);
  assign hit_way_o  = own_way[hit_sub_o];

  // ---------------------------------------------------------------------------
  // SET AND WAY
  // ---------------------------------------------------------------------------
  // Fewer busy ways wins, sub-table 0 on a tie. The op's own idle way of that
  // set is taken first, so that a tag never holds two ways of one set.
  assign pick_sub_o = KP_SUB_W'(busy_count[1] < busy_count[0]);

  always_comb begin
    if (sub_own[pick_sub_o]) begin
      pick_way_o = own_way[pick_sub_o];
    end else if (sub_free[pick_sub_o]) begin
      pick_way_o = free_way[pick_sub_o];
    end else begin
      pick_way_o = idle_way[pick_sub_o];
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_ALWAYS(two_sub_tables, KP_SUBS == 2)
  `KT_ASSERT_ALWAYS(own_in_valid, !check_i || (own_i & ~valid_i) == '0)
  `KT_ASSERT_ALWAYS(pick_has_room,
                    !check_i || all_busy_o || busy_count[pick_sub_o] != CountW'(Ways))
  `KT_ASSERT_ALWAYS(
      pick_not_busy,
      !check_i || any_hit_o || all_busy_o || !busy[int'(pick_sub_o)*Ways+int'(pick_way_o)])

endmodule
