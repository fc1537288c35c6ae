// Behavioral stand-in for the feature ALU, used only by the update pipeline testbench.
`include "kt_assert.svh"

// It keeps the ALU's port contract (op at c3, result twelve cycles later,
// state forwarded from the op fwd slots older) but replaces the statistics by
// order-sensitive integer mixes, so a wrong forwarding source changes the
// result.
module kt_pipe_tb_alu
  import kt_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  kt_alu_op_t  op_i,
  input  kt_stats_t   stats_i,
  output kt_alu_res_t res_o
);

  localparam int unsigned History = KT_SLOT * KT_FWD_MAX;
  localparam int unsigned VarW = $bits(kt_var_t);

  // ---------------------------------------------------------------------------
  // DELAY LINE
  // ---------------------------------------------------------------------------
  kt_alu_op_t op_q        [KT_ALU_LAT];
  kt_stats_t  stats_q     [KT_ALU_LAT];
  kt_stats_t  hist_q      [ 1:History];  // result stats, k cycles ago
  logic       hist_valid_q[ 1:History];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < KT_ALU_LAT; i++) begin
        op_q[i] <= '0;
      end
      for (int k = 1; k <= History; k++) begin
        hist_valid_q[k] <= 1'b0;
      end
    end else begin
      op_q[0] <= op_i;
      for (int i = 1; i < KT_ALU_LAT; i++) begin
        op_q[i] <= op_q[i-1];
      end
      hist_valid_q[1] <= res_o.valid;
      for (int k = 2; k <= History; k++) begin
        hist_valid_q[k] <= hist_valid_q[k-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stats_q[0] <= stats_i;
    for (int i = 1; i < KT_ALU_LAT; i++) begin
      stats_q[i] <= stats_q[i-1];
    end
    hist_q[1] <= res_o.stats;
    for (int k = 2; k <= History; k++) begin
      hist_q[k] <= hist_q[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  kt_alu_op_t op;
  kt_stats_t  prior;
  kt_stats_t  next;

  assign op = op_q[KT_ALU_LAT-1];

  always_comb begin
    prior = stats_q[KT_ALU_LAT-1];
    if (op.fwd != '0 && int'(op.fwd) <= KT_FWD_MAX) begin
      prior = hist_q[KT_SLOT*int'(op.fwd)];
    end

    next = prior;
    case (op.kind)
      ALU_INIT: begin
        next          = '0;
        next.len_mean = KT_MEAN_W'(op.len);
      end
      ALU_UPDATE: begin
        next.len_mean = prior.len_mean + KT_MEAN_W'(op.len);
        next.len_var = kt_var_t'(VarW'(prior.len_var) * VarW'(3) + VarW'(op.len) + VarW'(op.count));
        next.iat_mean = prior.iat_mean + KT_MEAN_W'(op.iat);
        next.iat_var = kt_var_t'(VarW'(prior.iat_var) * VarW'(5) + VarW'(op.iat) + VarW'(op.wexp));
      end
      default: next = prior;
    endcase

    res_o               = '0;
    res_o.valid         = op.valid;
    res_o.stats         = next;
    res_o.prior         = prior;
    res_o.len_mean_code = next.len_mean[15:0];
    res_o.len_var_code  = next.len_var[15:0];
    res_o.iat_mean_code = next.iat_mean[15:0];
    res_o.iat_var_code  = next.iat_var[VarW-1-:16];
  end

  // ---------------------------------------------------------------------------
  // CONTRACT CHECKS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(fwd_range, op_i.valid |-> int'(op_i.fwd) <= KT_FWD_MAX)
  `KT_ASSERT(fwd_source, op.valid && op.fwd != '0 |-> hist_valid_q[KT_SLOT*int'(op.fwd)])
  `KT_ASSERT(kind_known, op_i.valid |-> op_i.kind inside {ALU_PASS, ALU_INIT, ALU_UPDATE})

endmodule
