// Cover points of the update pipeline: lookup outcome per way, phase switch, scanner and credits.
`include "kt_assert.svh"

module kt_cover_pipe
  import kt_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          look_i,        // packet lookup in the table (c2)
    input logic                          hit_i,
    input logic        [   KT_WAY_W-1:0] hit_way_i,
    input logic                          evict_i,
    input logic        [   KT_WAY_W-1:0] way_i,
    input logic        [   KT_CNT_W-1:0] count_i,       // hit flow's count before the packet
    input logic        [  KT_WEXP_W-1:0] wexp_i,
    input logic        [KT_SAMPLE_W-1:0] iat_i,
    input logic                          slot_i,        // issue cycle of a slot
    input logic                          meta_valid_i,
    input logic                          vrd_empty_i,   // no verdict credit
    input logic                          exp_empty_i,   // no export credit
    input logic                          scan_issue_i,
    input kt_op_kind_e                   scan_kind_i,
    input logic                          scan_req_i
);

  logic hit, miss_free, miss_victim;

  assign hit         = look_i && hit_i;
  assign miss_free   = look_i && !hit_i && !evict_i;
  assign miss_victim = look_i && !hit_i && evict_i;

  // HIT, MISS AND VICTIM WITH EACH WAY
  `KT_COVER(hit_way0, hit && hit_way_i == 2'd0)
  `KT_COVER(hit_way1, hit && hit_way_i == 2'd1)
  `KT_COVER(hit_way2, hit && hit_way_i == 2'd2)
  `KT_COVER(hit_way3, hit && hit_way_i == 2'd3)
  `KT_COVER(insert_way0, miss_free && way_i == 2'd0)
  `KT_COVER(insert_way1, miss_free && way_i == 2'd1)
  `KT_COVER(insert_way2, miss_free && way_i == 2'd2)
  `KT_COVER(insert_way3, miss_free && way_i == 2'd3)
  `KT_COVER(victim_way0, miss_victim && way_i == 2'd0)
  `KT_COVER(victim_way1, miss_victim && way_i == 2'd1)
  `KT_COVER(victim_way2, miss_victim && way_i == 2'd2)
  `KT_COVER(victim_way3, miss_victim && way_i == 2'd3)

  // First exponential update, at each switch exponent
  `KT_COVER(phase_switch_k8, hit && wexp_i == 4'd8 && count_i == 16'd256)
  `KT_COVER(phase_switch_k9, hit && wexp_i == 4'd9 && count_i == 16'd512)
  `KT_COVER(phase_switch_k10, hit && wexp_i == 4'd10 && count_i == 16'd1024)
  `KT_COVER(phase_switch_k11, hit && wexp_i == 4'd11 && count_i == 16'd2048)
  `KT_COVER(phase_switch_k12, hit && wexp_i == 4'd12 && count_i == 16'd4096)

  // SATURATION
  `KT_COVER(count_saturated, hit && count_i == '1)
  `KT_COVER(iat_saturated, hit && iat_i == '1)

  // SCANNER UNDER TRAFFIC
  `KT_COVER(flush_under_traffic, scan_issue_i && scan_kind_i == OP_FLUSH && meta_valid_i)
  `KT_COVER(aging_under_traffic, scan_issue_i && scan_kind_i == OP_AGE && meta_valid_i)
  `KT_COVER(scan_waits_export_credit, slot_i && scan_req_i && !meta_valid_i && exp_empty_i)

  // CREDITS
  `KT_COVER(issue_waits_verdict_credit, slot_i && meta_valid_i && vrd_empty_i)
  `KT_COVER(issue_waits_export_credit, slot_i && meta_valid_i && !vrd_empty_i && exp_empty_i)

endmodule
