// Cover points at the block ports: output backpressure and export reasons.
`include "kt_assert.svh"

module kt_cover_top
  import kt_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input logic           pkt_valid_i,
    input logic           pkt_ready_i,
    input logic           vrd_valid_i,
    input logic           vrd_ready_i,
    input logic           exp_valid_i,
    input logic           exp_ready_i,
    input logic           exp_push_i,
    input kt_exp_reason_e exp_reason_i,
    input logic           in_valid_i,
    input logic           in_ready_i,
    input logic           init_done_i
);

  // EXPORT REASONS
  `KT_COVER(export_evicted, exp_push_i && exp_reason_i == EXP_EVICTED)
  `KT_COVER(export_aged, exp_push_i && exp_reason_i == EXP_AGED)
  `KT_COVER(export_flushed, exp_push_i && exp_reason_i == EXP_FLUSHED)

  // BACKPRESSURE
  `KT_COVER(pkt_held, pkt_valid_i && !pkt_ready_i)
  `KT_COVER(
      all_held,
      pkt_valid_i && !pkt_ready_i && vrd_valid_i && !vrd_ready_i && exp_valid_i && !exp_ready_i)
  `KT_COVER(input_stalled, init_done_i && in_valid_i && !in_ready_i)

endmodule
