// Cover points of one tree level: leaves and each way down.
`include "kt_assert.svh"

module kt_cover_tree_stage #(
    parameter int unsigned Level = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic walk_i,      // packet still walking at this level
    input logic leaf_bit_i,
    input logic take_high_i
);

  // Every node of the last level is a leaf, whatever its leaf bit
  if (Level == kt_pkg::KT_TREE_LEVELS - 1) begin : g_last
    logic unused_node;
    assign unused_node = ^{leaf_bit_i, take_high_i};

    `KT_COVER(leaf, walk_i)
  end else begin : g_inner
    `KT_COVER(leaf, walk_i && leaf_bit_i)
    `KT_COVER(test_low, walk_i && !leaf_bit_i && !take_high_i)
    `KT_COVER(test_high, walk_i && !leaf_bit_i && take_high_i)
  end

endmodule
