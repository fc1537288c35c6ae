// Cover points of the feature ALU: forwarding distance for each statistic.
`include "kt_assert.svh"

module kt_cover_alu
  import kt_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    // Op at the stage that reads the means
    input logic                mean_update_i,
    input logic                mean_iat_first_i,
    input logic [KT_FWD_W-1:0] mean_fwd_i,
    // Op at the stage that reads the variances
    input logic                var_update_i,
    input logic                var_iat_first_i,
    input logic [KT_FWD_W-1:0] var_fwd_i
);

  logic len_mean, iat_mean, len_var, iat_var;

  // The IAT statistics of a flow's second packet start afresh, so nothing is forwarded to them
  assign len_mean = mean_update_i;
  assign iat_mean = mean_update_i && !mean_iat_first_i;
  assign len_var  = var_update_i;
  assign iat_var  = var_update_i && !var_iat_first_i;

  // LENGTH MEAN
  `KT_COVER(len_mean_fwd1, len_mean && mean_fwd_i == 3'd1)
  `KT_COVER(len_mean_fwd2, len_mean && mean_fwd_i == 3'd2)
  `KT_COVER(len_mean_fwd3, len_mean && mean_fwd_i == 3'd3)
  `KT_COVER(len_mean_fwd4, len_mean && mean_fwd_i == 3'd4)
  `KT_COVER(len_mean_fwd5, len_mean && mean_fwd_i == 3'd5)

  // LENGTH VARIANCE
  `KT_COVER(len_var_fwd1, len_var && var_fwd_i == 3'd1)
  `KT_COVER(len_var_fwd2, len_var && var_fwd_i == 3'd2)
  `KT_COVER(len_var_fwd3, len_var && var_fwd_i == 3'd3)
  `KT_COVER(len_var_fwd4, len_var && var_fwd_i == 3'd4)
  `KT_COVER(len_var_fwd5, len_var && var_fwd_i == 3'd5)

  // IAT MEAN
  `KT_COVER(iat_mean_fwd1, iat_mean && mean_fwd_i == 3'd1)
  `KT_COVER(iat_mean_fwd2, iat_mean && mean_fwd_i == 3'd2)
  `KT_COVER(iat_mean_fwd3, iat_mean && mean_fwd_i == 3'd3)
  `KT_COVER(iat_mean_fwd4, iat_mean && mean_fwd_i == 3'd4)
  `KT_COVER(iat_mean_fwd5, iat_mean && mean_fwd_i == 3'd5)

  // IAT VARIANCE
  `KT_COVER(iat_var_fwd1, iat_var && var_fwd_i == 3'd1)
  `KT_COVER(iat_var_fwd2, iat_var && var_fwd_i == 3'd2)
  `KT_COVER(iat_var_fwd3, iat_var && var_fwd_i == 3'd3)
  `KT_COVER(iat_var_fwd4, iat_var && var_fwd_i == 3'd4)
  `KT_COVER(iat_var_fwd5, iat_var && var_fwd_i == 3'd5)

endmodule
