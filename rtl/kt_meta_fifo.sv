// Metadata FIFO between the parser and the update pipeline.
`include "kt_assert.svh"

module kt_meta_fifo
  import kt_pkg::*;
#(
  localparam int unsigned LevelW = $clog2(KT_META_DEPTH + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  push_i,
  input  kt_meta_t              data_i,
  input  logic                  pop_i,
  output logic                  valid_o,
  output kt_meta_t              data_o,
  output logic     [LevelW-1:0] level_o
);

  localparam int unsigned MetaW = $bits(kt_meta_t);

  logic             full;
  logic [MetaW-1:0] head;

  kt_fifo #(
      .Width(MetaW),
      .Depth(KT_META_DEPTH)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (data_i),
    .full_o (full),
    .pop_i  (pop_i),
    .valid_o(valid_o),
    .data_o (head),
    .level_o(level_o)
  );

  assign data_o = kt_meta_t'(head);

  // ASSERTIONS
  `KT_ASSERT(push_not_full, push_i |-> !full)
  `KT_ASSERT(pop_not_empty, pop_i |-> valid_o)
  `KT_ASSERT_KNOWN(control_known, {push_i, pop_i, valid_o, level_o})

endmodule
