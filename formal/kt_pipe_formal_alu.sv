// Abstract feature ALU whose results name the op that produced them.
`include "kt_assert.svh"

// The statistics are replaced by a version number in the low bits of the
// length mean. An op that updates or inserts a flow writes its own version,
// a pass forwards the version it started from, so a wrong forwarding source
// shows up as a wrong version in the writeback and the export.
module kt_pipe_formal_alu
  import kt_pkg::*;
#(
  parameter int unsigned VerW = 6
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  kt_alu_op_t             op_i,
  input  kt_stats_t              stats_i,
  input  logic        [VerW-1:0] ver_i,    // version of the op at c3
  output kt_alu_res_t            res_o,
  output logic        [VerW-1:0] prior_o   // version the op started from, at c15
);

  localparam int unsigned History = KT_SLOT * KT_FWD_MAX;

  // ---------------------------------------------------------------------------
  // DELAY LINES
  // ---------------------------------------------------------------------------
  logic         [KT_ALU_LAT-1:0]               valid_q;
  kt_alu_kind_e [KT_ALU_LAT-1:0]               kind_q;
  logic         [KT_ALU_LAT-1:0][KT_FWD_W-1:0] fwd_q;
  logic         [KT_ALU_LAT-1:0][    VerW-1:0] ver_q;
  logic         [KT_ALU_LAT-1:0][    VerW-1:0] ram_q;  // version read from the table
  logic         [     History:1][    VerW-1:0] hist_q;  // result version k cycles ago

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      kind_q  <= '{default: ALU_PASS};
      fwd_q   <= '0;
      ver_q   <= '0;
      ram_q   <= '0;
      hist_q  <= '0;
    end else begin
      valid_q[0] <= op_i.valid;
      kind_q[0]  <= op_i.kind;
      fwd_q[0]   <= op_i.fwd;
      ver_q[0]   <= ver_i;
      ram_q[0]   <= stats_i.len_mean[VerW-1:0];
      for (int i = 1; i < KT_ALU_LAT; i++) begin
        valid_q[i] <= valid_q[i-1];
        kind_q[i]  <= kind_q[i-1];
        fwd_q[i]   <= fwd_q[i-1];
        ver_q[i]   <= ver_q[i-1];
        ram_q[i]   <= ram_q[i-1];
      end
      hist_q[1] <= res_o.stats.len_mean[VerW-1:0];
      for (int k = 2; k <= History; k++) begin
        hist_q[k] <= hist_q[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT (c15)
  // ---------------------------------------------------------------------------
  localparam int unsigned Last = KT_ALU_LAT - 1;

  logic [VerW-1:0] prior;
  logic [VerW-1:0] next;

  always_comb begin
    prior = ram_q[Last];
    for (int d = 1; d <= KT_FWD_MAX; d++) begin
      if (fwd_q[Last] == KT_FWD_W'(d)) begin
        prior = hist_q[KT_SLOT*d];
      end
    end
    next                 = (kind_q[Last] == ALU_PASS) ? prior : ver_q[Last];

    res_o                = '0;
    res_o.valid          = valid_q[Last];
    res_o.stats.len_mean = KT_MEAN_W'(next);
    res_o.prior.len_mean = KT_MEAN_W'(prior);
    res_o.len_mean_code  = KT_SAMPLE_W'(next);
  end

  assign prior_o = prior;

endmodule
