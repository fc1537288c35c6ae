// Cover points at the policer's inputs, and the counter dump of the engine harness.
`include "kt_assert.svh"

module kt_cover_pol_top (
    input logic clk_i,
    input logic rst_ni,
    input logic vrd_valid_i,
    input logic rec_valid_i,
    input logic hold_i,
    input logic init_done_i
);

  // A verdict ahead of its frame's last beat
  `KT_COVER(verdict_waits_record, init_done_i && !hold_i && vrd_valid_i && !rec_valid_i)

  // The engine harness ends each test in its own process without writing the
  // counters, so they are written here when the model runs its final blocks.
  import "DPI-C" function void kt_cover_write();

  final kt_cover_write();

endmodule
