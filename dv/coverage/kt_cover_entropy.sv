// Cover points of the entropy estimator: window sizes, derivative counts and validity.
`include "kt_assert.svh"

module kt_cover_entropy
  import kt_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       valid_i,
    input kt_ent_m_e                  m_i,
    input logic      [KT_ENT_N_W-1:0] n_i,
    input logic                       ok_i,
    input logic      [  KT_WIN_W-1:0] payload_i
);

  // VALID AND INVALID AT EACH WINDOW
  `KT_COVER(valid_m64, valid_i && ok_i && m_i == ENT_M_64)
  `KT_COVER(valid_m128, valid_i && ok_i && m_i == ENT_M_128)
  `KT_COVER(valid_m256, valid_i && ok_i && m_i == ENT_M_256)
  `KT_COVER(invalid_m64, valid_i && !ok_i && m_i == ENT_M_64)
  `KT_COVER(invalid_m128, valid_i && !ok_i && m_i == ENT_M_128)
  `KT_COVER(invalid_m256, valid_i && !ok_i && m_i == ENT_M_256)

  // DERIVATIVE COUNTS
  `KT_COVER(valid_n4, valid_i && ok_i && n_i == 4'd4)
  `KT_COVER(valid_n5, valid_i && ok_i && n_i == 4'd5)
  `KT_COVER(valid_n6, valid_i && ok_i && n_i == 4'd6)
  `KT_COVER(valid_n7, valid_i && ok_i && n_i == 4'd7)
  `KT_COVER(valid_n8, valid_i && ok_i && n_i == 4'd8)

  `KT_COVER(zero_payload, valid_i && ok_i && payload_i == '0)

endmodule
