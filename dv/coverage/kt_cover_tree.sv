// Cover points of the tree: program banks seen by consecutive packets.
`include "kt_assert.svh"

module kt_cover_tree (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,
    input logic bank_i,
    input logic bank_valid_i
);

  logic seen_q;
  logic bank_q;
  logic bank_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= 1'b0;
      bank_q       <= 1'b0;
      bank_valid_q <= 1'b0;
    end else if (valid_i) begin
      seen_q       <= 1'b1;
      bank_q       <= bank_i;
      bank_valid_q <= bank_valid_i;
    end
  end

  `KT_COVER(bank_0, valid_i && bank_valid_i && !bank_i)
  `KT_COVER(bank_1, valid_i && bank_valid_i && bank_i)
  `KT_COVER(no_program, valid_i && !bank_valid_i)
  `KT_COVER(first_program, valid_i && seen_q && bank_valid_i && !bank_valid_q)
  `KT_COVER(bank_switch, valid_i && seen_q && bank_valid_q && bank_valid_i && bank_i != bank_q)

endmodule
