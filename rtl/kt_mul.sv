// Unsigned multiplier with an addend row, combinational.
`include "kt_assert.svh"

module kt_mul #(
  parameter  int unsigned AWidth   = 16,
  parameter  int unsigned BWidth   = 16,
  localparam int unsigned ProductW = AWidth + BWidth
) (
  input  logic [  AWidth-1:0] a_i,
  input  logic [  BWidth-1:0] b_i,
  input  logic [ProductW-1:0] addend_i,  // added as one more row, mod 2^ProductW
  output logic [ProductW-1:0] product_o
);

  if (AWidth < 2 || BWidth == 0) begin : g_width
    $error("operand widths out of range");
  end

  // The rows are reduced three to two by word-wide full adders, and the last
  // two are added through a Kogge-Stone carry network. Both are written as
  // logic, because synthesis built * and + into a slower product at our
  // clock. One block, so that the check below never sees a partly updated
  // product.
  always_comb begin
    logic [ProductW-1:0] level[AWidth+1];
    logic [ProductW-1:0] x, y, z;
    logic [ProductW-1:0] generate_word, propagate_word;
    int unsigned count, next;

    // PARTIAL PRODUCTS
    for (int i = 0; i < AWidth; i++) begin
      level[i] = ProductW'(b_i & {BWidth{a_i[i]}}) << i;
    end
    level[AWidth] = addend_i;

    // CARRY-SAVE TREE
    count = AWidth + 1;
    for (int step = 0; step <= AWidth; step++) begin
      if (count > 2) begin
        next = 0;
        for (int j = 0; j + 2 <= AWidth; j += 3) begin
          if (j + 2 < count) begin
            x = level[j];
            y = level[j+1];
            z = level[j+2];
            level[next] = x ^ y ^ z;
            level[next+1] = ((x & y) | (x & z) | (y & z)) << 1;
            next += 2;
          end
        end
        for (int j = 0; j <= AWidth; j++) begin
          if (j >= count - count % 3 && j < count) begin
            level[next] = level[j];
            next += 1;
          end
        end
        count = next;
      end
    end

    // CARRY NETWORK
    generate_word  = level[0] & level[1];
    propagate_word = level[0] ^ level[1];
    for (int span = 1; span < ProductW; span *= 2) begin
      generate_word  = generate_word | (propagate_word & (generate_word << span));
      propagate_word = propagate_word & (propagate_word << span);
    end
    product_o = level[0] ^ level[1] ^ (generate_word << 1);

`ifndef SYNTHESIS
    if (!$isunknown({a_i, b_i, addend_i})) begin
      product_matches :
      assert (product_o == ProductW'(ProductW'(a_i) * ProductW'(b_i) + addend_i))
      else $error("assertion %m failed");
    end
`endif
  end

endmodule
