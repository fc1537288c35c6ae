// Set-associative flow table with the bypassed set view and the lookup.
`include "kt_assert.svh"

module kt_flow_table
  import kt_pkg::*;
#(
  parameter  int unsigned Sets = KT_SETS,
  parameter  int unsigned Ways = KT_WAYS,
  localparam int unsigned SetW = $clog2(Sets),
  localparam int unsigned WayW = $clog2(Ways)
) (
  input logic clk_i,
  input logic rst_ni,

  // Read in the issue cycle (c0)
  input logic            rd_i,
  input logic [SetW-1:0] rd_set_i,

  // Write in writeback (c16) or the reset sweep
  input logic                 wr_i,
  input logic      [SetW-1:0] wr_set_i,
  input logic      [Ways-1:0] wr_ways_i,
  input kt_entry_t            wr_entry_i,

  // Lookup key and in-flight overlay (c1)
  input logic                      view_load_i,
  input logic                      key_scan_i,     // scanner op visits key_way_i
  input logic                      key_flush_i,
  input logic      [ KT_TAG_W-1:0] key_tag_i,
  input logic      [     WayW-1:0] key_way_i,
  input logic      [KT_TIME_W-1:0] key_time_i,     // arrival or scanner time
  input logic      [KT_TIME_W-1:0] age_timeout_i,
  input logic      [     Ways-1:0] ovl_hit_i,
  input kt_entry_t [     Ways-1:0] ovl_entry_i,    // stats unused

  // Lookup result (c2)
  output logic                                      hit_o,
  output logic      [       WayW-1:0]               hit_way_o,
  output logic                                      evict_o,      // chosen way is valid and leaves
  output logic      [       WayW-1:0]               way_o,
  output logic      [   KT_TAG_W-1:0]               way_tag_o,
  output logic      [   KT_CNT_W-1:0]               way_count_o,
  output logic      [  KT_TIME_W-1:0]               way_last_o,
  output logic      [KT_SAMPLE_W-1:0]               way_iat_o,
  output kt_stats_t                                 way_stats_o,  // as read from the RAM
  output logic      [       Ways-1:0][KT_CNT_W-1:0] view_count_o
);

  // ---------------------------------------------------------------------------
  // WAY RAMS
  // ---------------------------------------------------------------------------
  kt_entry_t [Ways-1:0] ram_entry;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    logic [KT_ENTRY_W-1:0] rdata;

    kt_ram_sp #(
        .Depth(Sets),
        .Width(KT_ENTRY_W)
    ) u_ram (
      .clk_i  (clk_i),
      .req_i  (rd_i || (wr_i && wr_ways_i[w])),
      .we_i   (wr_i),
      .addr_i (wr_i ? wr_set_i : rd_set_i),
      .wdata_i(wr_entry_i),
      .rdata_o(rdata)
    );

    assign ram_entry[w] = kt_entry_t'(rdata);
  end

  // ---------------------------------------------------------------------------
  // BYPASSED SET VIEW (c1)
  // ---------------------------------------------------------------------------
  // Idle time and tag match are formed on both sources in parallel and then
  // selected, which keeps the RAM output to one subtract and one mux.
  logic      [     Ways-1:0]                view_valid_q;
  logic      [     Ways-1:0]                view_match_q;
  logic      [     Ways-1:0][ KT_TAG_W-1:0] view_tag_q;
  logic      [     Ways-1:0][ KT_CNT_W-1:0] view_count_q;
  logic      [     Ways-1:0][KT_TIME_W-1:0] view_last_q;
  logic      [     Ways-1:0][KT_TIME_W-1:0] view_idle_q;
  kt_stats_t [     Ways-1:0]                view_stats_q;
  logic                                     scan_q;
  logic                                     flush_q;
  logic      [     WayW-1:0]                visit_q;
  logic      [KT_TIME_W-1:0]                timeout_q;

  for (genvar w = 0; w < Ways; w++) begin : g_view
    logic [KT_TIME_W-1:0] idle_ram, idle_ovl;
    logic match_ram, match_ovl;

    assign idle_ram  = key_time_i - ram_entry[w].last;
    assign idle_ovl  = key_time_i - ovl_entry_i[w].last;
    assign match_ram = (ram_entry[w].tag == key_tag_i);
    assign match_ovl = (ovl_entry_i[w].tag == key_tag_i);

    always_ff @(posedge clk_i) begin
      if (view_load_i) begin
        view_valid_q[w] <= ovl_hit_i[w] ? ovl_entry_i[w].valid : ram_entry[w].valid;
        view_match_q[w] <= ovl_hit_i[w] ? match_ovl : match_ram;
        view_tag_q[w]   <= ovl_hit_i[w] ? ovl_entry_i[w].tag : ram_entry[w].tag;
        view_count_q[w] <= ovl_hit_i[w] ? ovl_entry_i[w].count : ram_entry[w].count;
        view_last_q[w]  <= ovl_hit_i[w] ? ovl_entry_i[w].last : ram_entry[w].last;
        view_idle_q[w]  <= ovl_hit_i[w] ? idle_ovl : idle_ram;
        view_stats_q[w] <= ram_entry[w].stats;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (view_load_i) begin
      scan_q    <= key_scan_i;
      flush_q   <= key_flush_i;
      visit_q   <= key_way_i;
      timeout_q <= age_timeout_i;
    end
  end

  // ---------------------------------------------------------------------------
  // TAG COMPARE AND VICTIM CHOICE (c2)
  // ---------------------------------------------------------------------------
  logic [Ways-1:0] hit_vec;
  logic [Ways-1:0] oldest_vec;
  logic [Ways-1:0] expired_vec;
  logic [WayW-1:0] hit_way, free_way, oldest_way, pkt_way;
  logic any_free;

  assign hit_vec = view_valid_q & view_match_q;

  // Largest idle time, ties to the lowest way: way w must beat every lower
  // way strictly and every higher way at least equal.
  for (genvar w = 0; w < Ways; w++) begin : g_oldest
    logic [Ways-1:0] beats;
    for (genvar v = 0; v < Ways; v++) begin : g_pair
      if (v < w) begin : g_lower
        assign beats[v] = view_idle_q[w] > view_idle_q[v];
      end else if (v > w) begin : g_higher
        assign beats[v] = view_idle_q[w] >= view_idle_q[v];
      end else begin : g_self
        assign beats[v] = 1'b1;
      end
    end
    assign oldest_vec[w]  = &beats;
    assign expired_vec[w] = view_idle_q[w] > timeout_q;
  end

  always_comb begin
    hit_way    = '0;
    free_way   = '0;
    oldest_way = '0;
    any_free   = 1'b0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (hit_vec[w]) begin
        hit_way = WayW'(w);
      end
      if (!view_valid_q[w]) begin
        free_way = WayW'(w);
        any_free = 1'b1;
      end
      if (oldest_vec[w]) begin
        oldest_way = WayW'(w);
      end
    end
  end

  assign hit_o     = !scan_q && (|hit_vec);
  assign hit_way_o = hit_way;
  assign pkt_way   = hit_o ? hit_way : (any_free ? free_way : oldest_way);
  assign way_o     = scan_q ? visit_q : pkt_way;

  always_comb begin
    if (scan_q) begin
      evict_o = view_valid_q[visit_q] && (flush_q || expired_vec[visit_q]);
    end else begin
      evict_o = !hit_o && !any_free;
    end
  end

  // Chosen way
  logic [KT_TIME_W-1:0] chosen_idle;

  assign way_tag_o = view_tag_q[way_o];
  assign way_count_o = view_count_q[way_o];
  assign way_last_o = view_last_q[way_o];
  assign way_stats_o = view_stats_q[way_o];
  assign view_count_o = view_count_q;

  // The IAT sample only matters on a hit, so it follows the short hit path
  assign chosen_idle = view_idle_q[hit_way];
  assign way_iat_o   = (chosen_idle[KT_TIME_W-1:KT_SAMPLE_W] != '0) ? '1 : chosen_idle[KT_SAMPLE_W-1:0];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic view_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      view_live_q <= 1'b0;
    end else begin
      view_live_q <= view_load_i;
    end
  end

  // At most one valid way per tag in every bypassed view
  logic dup_tag;

  always_comb begin
    dup_tag = 1'b0;
    for (int a = 0; a < Ways; a++) begin
      for (int b = a + 1; b < Ways; b++) begin
        if (view_valid_q[a] && view_valid_q[b] && view_tag_q[a] == view_tag_q[b]) begin
          dup_tag = 1'b1;
        end
      end
    end
  end

  `KT_ASSERT_ALWAYS(one_way_per_flow, !(view_live_q && dup_tag))
  `KT_ASSERT_ALWAYS(no_read_with_write, !(rd_i && wr_i))
  `KT_ASSERT_ALWAYS(one_hit, !(view_live_q && !scan_q) || ((hit_vec & (hit_vec - 1'b1)) == '0))
  `KT_ASSERT_ALWAYS(one_oldest,
                    !view_live_q || (oldest_vec != '0 && (oldest_vec & (oldest_vec - 1'b1)) == '0))
  `KT_ASSERT_KNOWN(ctrl_known, {rd_i, wr_i})
  `KT_ASSERT(result_known, view_live_q |-> !$isunknown({hit_o, evict_o, way_o}))

endmodule
