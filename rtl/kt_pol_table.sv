// Policer flow table: two sub-tables of six-way sets of meter contexts.
`include "kt_assert.svh"

module kt_pol_table
  import kt_pol_pkg::*;
#(
  parameter int unsigned Sets = KP_SETS,  // sets of one sub-table
  parameter int unsigned Ways = KP_WAYS,
  localparam int unsigned SetW = $clog2(Sets)
) (
  input logic clk_i,
  input logic rst_ni,

  // Read every way of one set in each enabled sub-table, data one cycle later
  input  logic      [KP_SUBS-1:0]           rd_i,
  input  logic      [KP_SUBS-1:0][SetW-1:0] rd_sets_i,
  output kp_entry_t [KP_SUBS-1:0][Ways-1:0] rd_entries_o,

  // Write the enabled ways of one set index
  input logic                              wr_i,
  input logic      [   SetW-1:0]           wr_set_i,
  input logic      [KP_SUBS-1:0][Ways-1:0] wr_ways_i,
  input kp_entry_t [   Ways-1:0]           wr_entries_i
);

  // ---------------------------------------------------------------------------
  // MACROS
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < KP_SUBS; s++) begin : g_sub
    logic [SetW-1:0] addr;

    // Each set is gated by its own strobe and the two are ORed, rather than
    // chosen by wr_i and its complement, so no strobe reaches the macro
    // address on paths of opposite sense. An idle sub-table sees 0.
    assign addr = ({SetW{wr_i}} & wr_set_i) | ({SetW{rd_i[s]}} & rd_sets_i[s]);

    for (genvar w = 0; w < Ways; w++) begin : g_way
      logic                  req;
      logic [KP_ENTRY_W-1:0] rdata;

      assign req = rd_i[s] || (wr_i && wr_ways_i[s][w]);

      kt_ram_sp #(
          .Depth(Sets),
          .Width(KP_ENTRY_W)
      ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (wr_i),
        .addr_i (addr),
        .wdata_i(wr_entries_i[w]),
        .rdata_o(rdata)
      );

      assign rd_entries_o[s][w] = kp_entry_t'(rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_ALWAYS(no_read_with_write, !(|rd_i && wr_i))
  `KT_ASSERT_KNOWN(ctrl_known, {rd_i, wr_i})
  `KT_ASSERT(read_sets_known, |rd_i |-> !$isunknown(rd_sets_i))
  `KT_ASSERT(write_set_known, wr_i |-> !$isunknown({wr_set_i, wr_ways_i}))

endmodule
