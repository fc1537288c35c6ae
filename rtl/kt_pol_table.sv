// Policer flow table: four ways of meter contexts on two macro rows.
`include "kt_assert.svh"

module kt_pol_table
  import kt_pol_pkg::*;
#(
  parameter  int unsigned Sets     = KP_SETS,
  parameter  int unsigned Ways     = KP_WAYS,
  localparam int unsigned SetW     = $clog2(Sets),
  localparam int unsigned RowDepth = Sets / KP_ROWS,
  localparam int unsigned RowAddrW = $clog2(RowDepth)
) (
  input logic clk_i,
  input logic rst_ni,

  // Read every way of a set, data one cycle later
  input  logic                 rd_i,
  input  logic      [SetW-1:0] rd_set_i,
  output kp_entry_t [Ways-1:0] rd_entries_o,

  // Write the enabled ways of a set
  input logic                 wr_i,
  input logic      [SetW-1:0] wr_set_i,
  input logic      [Ways-1:0] wr_ways_i,
  input kp_entry_t [Ways-1:0] wr_entries_i
);

  // ---------------------------------------------------------------------------
  // MACROS
  // ---------------------------------------------------------------------------
  logic [RowAddrW-1:0] addr;
  logic                rd_row;
  logic                wr_row;
  logic                rd_row_q;

  assign addr   = wr_i ? wr_set_i[RowAddrW-1:0] : rd_set_i[RowAddrW-1:0];
  assign rd_row = rd_set_i[SetW-1];
  assign wr_row = wr_set_i[SetW-1];

  logic [Ways-1:0][KP_ROWS-1:0][KP_ENTRY_W-1:0] rdata;

  for (genvar w = 0; w < Ways; w++) begin : g_way
    for (genvar r = 0; r < KP_ROWS; r++) begin : g_row
      logic req;

      assign req = (rd_i && rd_row == r[0]) || (wr_i && wr_ways_i[w] && wr_row == r[0]);

      kt_ram_sp #(
          .Depth(RowDepth),
          .Width(KP_ENTRY_W)
      ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (wr_i),
        .addr_i (addr),
        .wdata_i(wr_entries_i[w]),
        .rdata_o(rdata[w][r])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rd_i) begin
      rd_row_q <= rd_row;
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : g_rdata
    assign rd_entries_o[w] = kp_entry_t'(rdata[w][rd_row_q]);
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_ALWAYS(no_read_with_write, !(rd_i && wr_i))
  `KT_ASSERT_KNOWN(ctrl_known, {rd_i, wr_i})
  `KT_ASSERT(read_set_known, rd_i |-> !$isunknown(rd_set_i))
  `KT_ASSERT(write_set_known, wr_i |-> !$isunknown({wr_set_i, wr_ways_i}))

endmodule
