// Single-port RAM wrapper with one-cycle read latency.
`include "kt_assert.svh"

// Arrays above MacroBits are tiled from 2048x39 macros when KT_MACROS is
// defined, and flops otherwise. A read during a write returns the old word.
module kt_ram_sp #(
  parameter  int unsigned Depth = 2048,
  parameter  int unsigned Width = 39,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             req_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  localparam int unsigned MacroWidth = 39;
  localparam int unsigned Tiles = (Width + MacroWidth - 1) / MacroWidth;
`ifdef KT_MACROS
  localparam int unsigned MacroBits = 4096;
  localparam int unsigned MacroDepth = 2048;
  localparam bit UseMacro = (Depth * Width > MacroBits) && (Depth == MacroDepth);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    logic [Tiles*MacroWidth-1:0] wdata_pad, rdata_pad;

    assign wdata_pad = (Tiles * MacroWidth)'(wdata_i);

    // The macro is only named in builds that map RAMs to it
`ifdef KT_MACROS
    for (genvar t = 0; t < Tiles; t++) begin : g_tile
      fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_pad[t*MacroWidth+:MacroWidth]),
        .rd_out (rdata_pad[t*MacroWidth+:MacroWidth])
      );
    end
`endif

    assign rdata_o = rdata_pad[Width-1:0];
  end else begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  `KT_ASSERT_KNOWN(ctrl_known, {req_i, we_i}, clk_i, 1'b1)

endmodule
