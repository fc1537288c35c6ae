// Cover points of the policer's record side: a full record queue and a saturated length.
`include "kt_assert.svh"

module kt_cover_pol_join (
    input logic clk_i,
    input logic rst_ni,
    input logic first_i,     // a first beat offered out of the time-step hold
    input logic admit_i,
    input logic push_i,
    input logic len_sat_i
);

  `KT_COVER(record_queue_full, first_i && !admit_i)
  `KT_COVER(length_saturated, push_i && len_sat_i)

endmodule
