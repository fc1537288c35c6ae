// Set index and tag of a flow key as fixed XOR trees.
module kt_rx_crc
  import kt_pkg::*;
#(
  parameter int unsigned KeyBytes = 38,
  parameter int unsigned SetW = KT_SET_W,
  localparam int unsigned KeyW = 8 * KeyBytes
) (
  input  logic [KeyBytes-1:0][7:0] key_i,  // key_i[0] is hashed first
  output logic [    SetW-1:0]      set_o,
  output logic [KT_TAG_W-1:0]      tag_o
);

  localparam int unsigned CrcW = 32;
  localparam logic [CrcW-1:0] PolyIeee = 32'hEDB8_8320;  // reflected CRC-32
  localparam logic [CrcW-1:0] PolyCastagnoli = 32'h82F6_3B78;  // reflected CRC-32C

  typedef logic [KeyW-1:0] crc_matrix_t[CrcW];

  // MATRIX BUILD
  // Runs the reflected shift register on symbols, so row j lists the key bits
  // that feed remainder bit j. Bit 8*i+b of the key is bit b of byte i, which
  // is the order the serial CRC takes them in.
  function automatic crc_matrix_t crc_matrix(logic [CrcW-1:0] poly);
    crc_matrix_t            rows;
    logic        [KeyW-1:0] feedback;
    for (int j = 0; j < CrcW; j++) begin
      rows[j] = '0;
    end
    for (int p = 0; p < KeyW; p++) begin
      feedback    = rows[0];
      feedback[p] = ~feedback[p];
      for (int j = 0; j < CrcW - 1; j++) begin
        rows[j] = rows[j+1] ^ (poly[j] ? feedback : '0);
      end
      rows[CrcW-1] = poly[CrcW-1] ? feedback : '0;
    end
    return rows;
  endfunction

  // Remainder of an all-zero key with init and final XOR of all ones
  function automatic logic [CrcW-1:0] crc_offset(logic [CrcW-1:0] poly);
    logic [CrcW-1:0] remainder;
    remainder = '1;
    for (int p = 0; p < KeyW; p++) begin
      remainder = remainder[0] ? (remainder >> 1) ^ poly : remainder >> 1;
    end
    return ~remainder;
  endfunction

  localparam crc_matrix_t IeeeRows = crc_matrix(PolyIeee);
  localparam crc_matrix_t CastagnoliRows = crc_matrix(PolyCastagnoli);
  localparam logic [CrcW-1:0] IeeeOffset = crc_offset(PolyIeee);
  localparam logic [CrcW-1:0] CastagnoliOffset = crc_offset(PolyCastagnoli);

  // XOR TREES
  logic [KeyW-1:0] key_bits;

  assign key_bits = key_i;

  always_comb begin
    for (int j = 0; j < SetW; j++) begin
      set_o[j] = ^(key_bits & IeeeRows[j]) ^ IeeeOffset[j];
    end
    for (int j = 0; j < KT_TAG_W; j++) begin
      tag_o[j] = ^(key_bits & CastagnoliRows[j]) ^ CastagnoliOffset[j];
    end
  end

endmodule
