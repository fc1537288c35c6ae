// Payload entropy estimate from binary derivatives, one request per cycle.
`include "kt_assert.svh"

module kt_entropy
  import kt_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  kt_ent_req_t req_i,
  output kt_ent_res_t res_o
);

  localparam int unsigned Orders = 7;  // derivative orders 0 to 6
  localparam int unsigned Reach = Orders - 1;  // bits beyond j read by order 6
  localparam int unsigned Groups = 16;
  localparam int unsigned GroupW = KT_WIN_W / Groups;
  localparam int unsigned GroupCntW = $clog2(GroupW + 1);
  localparam int unsigned CountW = $clog2(KT_WIN_W + 1);
  localparam int unsigned FoldW = CountW - 1;
  localparam int unsigned Prod1W = FoldW + 3;  // f k, k up to 6
  localparam int unsigned Prod2W = FoldW + 6;  // f k^2
  localparam int unsigned ProbW = 16;  // u in units of 2^-16
  localparam int unsigned IndexW = 10;
  localparam int unsigned TableW = 17;
  localparam int unsigned SumW = TableW + Orders - 1;
  localparam int unsigned GuardW = 4;
  localparam int unsigned ScaledW = SumW + GuardW;
  localparam int unsigned Terms = 7;
  localparam int unsigned Operands = Terms + 1;  // inputs of the carry-save tree
  localparam int unsigned QW = 21;
  localparam int unsigned ValueW = 17;
  localparam int unsigned LenW = 3;  // L = n - 1, 3 to 7
  localparam int unsigned Last = KT_ENT_LAT;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [GroupCntW-1:0] count_group(logic [GroupW-1:0] bits);
    logic [1:0] level1[8];
    logic [2:0] level2[4];
    logic [3:0] level3[2];
    for (int i = 0; i < 8; i++) begin
      level1[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      level2[i] = 3'(level1[2*i]) + 3'(level1[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level3[i] = 4'(level2[2*i]) + 4'(level2[2*i+1]);
    end
    return GroupCntW'(level3[0]) + GroupCntW'(level3[1]);
  endfunction

  function automatic logic [CountW-1:0] sum_groups(logic [Groups-1:0][GroupCntW-1:0] counts);
    logic [5:0] level1[8];
    logic [6:0] level2[4];
    logic [7:0] level3[2];
    for (int i = 0; i < 8; i++) begin
      level1[i] = 6'(counts[2*i]) + 6'(counts[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      level2[i] = 7'(level1[2*i]) + 7'(level1[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level3[i] = 8'(level2[2*i]) + 8'(level2[2*i+1]);
    end
    return CountW'(level3[0]) + CountW'(level3[1]);
  endfunction

  // Constant factor as a sum of shifted copies, so no multiplier is built
  function automatic logic [Prod2W-1:0] times_const(logic [FoldW-1:0] value, int unsigned factor);
    logic [Prod2W-1:0] acc;
    acc = '0;
    for (int b = 0; b < 6; b++) begin
      if (factor[b]) begin
        acc = acc + (Prod2W'(value) << b);
      end
    end
    return acc;
  endfunction

  // Tree of 3:2 counters. The two words returned add up to the operands modulo 2^SumW.
  function automatic logic [1:0][SumW-1:0] carry_save(logic [Operands-1:0][SumW-1:0] operands);
    logic [3*Operands-5:0][SumW-1:0] words;
    words[Operands-1:0] = operands;
    for (int i = 0; i < Operands - 2; i++) begin
      words[Operands+2*i] = words[3*i] ^ words[3*i+1] ^ words[3*i+2];
      words[Operands+2*i+1] = (words[3*i] & words[3*i+1] | words[3*i] & words[3*i+2] |
                               words[3*i+1] & words[3*i+2]) << 1;
    end
    return words[3*Operands-5-:2];
  endfunction

  // d^k[j] is the xor of g[j+i] over the i with C(k, i) odd, i.e. i a bit subset of k
  function automatic logic [Reach:0] pascal_mask(int unsigned order);
    logic [Reach:0] mask;
    for (int i = 0; i <= Reach; i++) begin
      mask[i] = ((i & ~order) == 0) && (i <= order);
    end
    return mask;
  endfunction

  function automatic logic [ScaledW-1:0] series_term(logic [ScaledW-1:0] scaled,
                                                     logic [LenW-1:0] len, int unsigned term);
    case (len)
      3'd3:    return scaled >> (3 * term);
      3'd4:    return scaled >> (4 * term);
      3'd5:    return scaled >> (5 * term);
      3'd6:    return scaled >> (6 * term);
      default: return scaled >> (7 * term);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROL PIPE
  // ---------------------------------------------------------------------------
  logic [Last:1] valid_q;
  logic [Last-1:1] ok_q;
  kt_ent_m_e m_q[1:4];
  logic [LenW-1:0] len_q[1:8];
  logic [KT_SAMPLE_W-1:0] thr_q[1:11];

  logic [Orders-1:0][Groups-1:0] above64_q;  // m > 64, one copy per order and group
  logic [Orders-1:0][Groups-1:0] above128_q;  // m > 128, likewise
  kt_ent_m_e [Orders-1:0] m_fold_q;
  kt_ent_m_e [Orders-1:0] m_prob_q;
  logic [Orders-1:0] weight_on_q;
  logic [Terms:1][LenW-1:0] len_term_q;

  kt_ent_m_e m_code;
  logic [LenW-1:0] len;
  logic ok;

  // Reserved codes fall back to the nearest legal setting
  always_comb begin
    m_code = (req_i.ent_m == ENT_M_64 || req_i.ent_m == ENT_M_128) ? req_i.ent_m : ENT_M_256;
    if (req_i.ent_n < KT_ENT_N_W'(KT_ENT_N_MIN)) begin
      len = LenW'(KT_ENT_N_MIN - 1);
    end else if (req_i.ent_n > KT_ENT_N_W'(KT_ENT_N_MAX)) begin
      len = LenW'(KT_ENT_N_MAX - 1);
    end else begin
      len = LenW'(req_i.ent_n - 1'b1);
    end
    case (m_code)
      ENT_M_64:  ok = (req_i.pay_bytes >= KT_WIN_CNT_W'(8));
      ENT_M_128: ok = (req_i.pay_bytes >= KT_WIN_CNT_W'(16));
      default:   ok = (req_i.pay_bytes >= KT_WIN_CNT_W'(32));
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Last-1:1], req_i.valid};
    end
  end

  always_ff @(posedge clk_i) begin
    ok_q     <= {ok_q[Last-2:1], ok};
    m_q[1]   <= m_code;
    len_q[1] <= len;
    thr_q[1] <= req_i.thr;
    for (int i = 2; i <= 4; i++) begin
      m_q[i] <= m_q[i-1];
    end
    for (int i = 2; i <= 8; i++) begin
      len_q[i] <= len_q[i-1];
    end
    for (int i = 2; i <= 11; i++) begin
      thr_q[i] <= thr_q[i-1];
    end
    for (int k = 0; k < Orders; k++) begin
      weight_on_q[k] <= LenW'(k) < len_q[6];
    end
  end

  // MODE COPIES
  // Each order, and each group of 16 derivative bits, reads its own copy of the
  // decoded mode, so that no register fans out over a whole stage. The keep
  // attribute stops synthesis from joining the equal copies.
  (* keep *)
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Orders; k++) begin
      above64_q[k]  <= {Groups{m_code != ENT_M_64}};
      above128_q[k] <= {Groups{m_code == ENT_M_256}};
      m_fold_q[k]   <= m_q[2];
      m_prob_q[k]   <= m_q[4];
    end
    for (int j = 1; j <= Terms; j++) begin
      len_term_q[j] <= len_q[8];
    end
  end

  // ---------------------------------------------------------------------------
  // WINDOW
  // ---------------------------------------------------------------------------
  logic [KT_WIN_W-1:0] window_q;
  logic [KT_WIN_W+Reach-1:0] bits;  // g, zero past the window

  always_ff @(posedge clk_i) begin
    window_q <= req_i.payload;
  end

  always_comb begin
    bits = '0;
    for (int j = 0; j < KT_WIN_W; j++) begin
      bits[j] = window_q[KT_WIN_W-1-j];
    end
  end

  // ---------------------------------------------------------------------------
  // ORDERS
  // ---------------------------------------------------------------------------
  logic [Orders-1:0][Groups-1:0][GroupCntW-1:0] group_q;
  logic [Orders-1:0][CountW-1:0]                count_q;
  logic [Orders-1:0][ FoldW-1:0]                fold_q;
  logic [Orders-1:0][ FoldW-1:0]                fold2_q;
  logic [Orders-1:0][Prod1W-1:0]                prod1_q;
  logic [Orders-1:0][Prod2W-1:0]                prod2_q;
  logic [Orders-1:0][IndexW-1:0]                index_q;
  logic [Orders-1:0][TableW-1:0]                entry_q;

  for (genvar k = 0; k < Orders; k++) begin : g_order
    localparam logic [Reach:0] Taps = pascal_mask(k);

    logic [KT_WIN_W-1:0] counted;
    logic [KT_WIN_W-1:0] deriv;
    logic [  CountW-1:0] size;
    logic [  CountW-1:0] rest;
    logic                upper;
    logic [   ProbW-1:0] prob;
    logic [  IndexW-1:0] index;
    logic [  TableW-1:0] entry;

    // DERIVATIVE AND GROUP COUNTS
    // Bits of d^k inside the window, j < m - k
    always_comb begin
      for (int j = 0; j < KT_WIN_W; j++) begin
        if (j + k < 64) begin
          counted[j] = 1'b1;
        end else if (j + k < 128) begin
          counted[j] = above64_q[k][j/GroupW];
        end else if (j + k < 256) begin
          counted[j] = above128_q[k][j/GroupW];
        end else begin
          counted[j] = 1'b0;
        end
        deriv[j] = counted[j] && ^(bits[j+:Reach+1] & Taps);
      end
    end

    always_ff @(posedge clk_i) begin
      for (int q = 0; q < Groups; q++) begin
        group_q[k][q] <= count_group(deriv[q*GroupW+:GroupW]);
      end
    end

    // COUNT
    always_ff @(posedge clk_i) begin
      count_q[k] <= sum_groups(group_q[k]);
    end

    // FOLD
    always_comb begin
      case (m_fold_q[k])
        ENT_M_64:  size = CountW'(64 - k);
        ENT_M_128: size = CountW'(128 - k);
        default:   size = CountW'(256 - k);
      endcase
      rest  = size - count_q[k];
      upper = ({count_q[k], 1'b0} > {1'b0, size});
    end

    always_ff @(posedge clk_i) begin
      fold_q[k] <= FoldW'(upper ? rest : count_q[k]);
    end

    // SERIES PRODUCTS
    always_ff @(posedge clk_i) begin
      fold2_q[k] <= fold_q[k];
      prod1_q[k] <= Prod1W'(times_const(fold_q[k], k));
      prod2_q[k] <= times_const(fold_q[k], k * k);
    end

    // PROBABILITY
    always_comb begin
      case (m_prob_q[k])
        ENT_M_64: begin
          prob = (ProbW'(fold2_q[k]) << 10) + (ProbW'(prod1_q[k]) << 4) + ProbW'(prod2_q[k] >> 2);
        end
        ENT_M_128: begin
          prob = (ProbW'(fold2_q[k]) << 9) + (ProbW'(prod1_q[k]) << 2) + ProbW'(prod2_q[k] >> 5);
        end
        default: begin
          prob = (ProbW'(fold2_q[k]) << 8) + ProbW'(prod1_q[k]) + ProbW'(prod2_q[k] >> 8);
        end
      endcase
    end

    // TABLE INDEX
    always_comb begin
      priority casez (prob[15:10])
        6'b1?????: index = {3'd6, prob[14:8]};
        6'b01????: index = {3'd5, prob[13:7]};
        6'b001???: index = {3'd4, prob[12:6]};
        6'b0001??: index = {3'd3, prob[11:5]};
        6'b00001?: index = {3'd2, prob[10:4]};
        6'b000001: index = {3'd1, prob[9:3]};
        default:   index = {3'd0, prob[9:3]};
      endcase
    end

    always_ff @(posedge clk_i) begin
      index_q[k] <= index;
    end

    // TABLE
    kt_entropy_table u_table (
      .index_i(index_q[k]),
      .value_o(entry)
    );

    always_ff @(posedge clk_i) begin
      entry_q[k] <= entry;
    end

    `KT_ASSERT_ALWAYS(prob_range, !valid_q[5] || prob <= ProbW'(1 << (ProbW - 1)))
  end

  // ---------------------------------------------------------------------------
  // WEIGHTED SUM
  // ---------------------------------------------------------------------------
  logic [Operands-1:0][SumW-1:0] weighted;
  logic [1:0][SumW-1:0] sum_pair_q;  // S in carry-save form
  logic [SumW-1:0] sum_q;

  always_comb begin
    weighted = '0;
    for (int k = 0; k < Orders; k++) begin
      if (weight_on_q[k]) begin
        weighted[k] = SumW'(entry_q[k]) << k;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    sum_pair_q <= carry_save(weighted);
    sum_q      <= sum_pair_q[0] + sum_pair_q[1];
  end

  // ---------------------------------------------------------------------------
  // NORMALIZATION
  // ---------------------------------------------------------------------------
  // Division by 2^L - 1 as the series 2^-L + 2^-2L + ..., split over two cycles
  logic [ScaledW-1:0] scaled;
  logic [Operands-1:0][SumW-1:0] series;
  logic [1:0][SumW-1:0] series_pair;
  logic [1:0][QW-1:0] series_pair_q;  // Q + 8 in carry-save form
  logic [ValueW-1:0] quotient;
  logic [KT_SAMPLE_W-1:0] quotient_q;

  assign scaled = {sum_q, GuardW'(0)};

  always_comb begin
    series[0] = SumW'(1 << (GuardW - 1));
    for (int j = 1; j <= Terms; j++) begin
      series[j] = SumW'(series_term(scaled, len_term_q[j], j));
    end
    series_pair = carry_save(series);
  end

  // The pair can wrap past 2^QW. The add must stay QW bits wide to drop that carry.
  assign quotient = ValueW'(QW'(series_pair_q[0] + series_pair_q[1]) >> GuardW);

  // The largest entries that the orders can reach normalize to 0xFFFF, so the
  // top bit of the quotient is never set and the value needs no saturation
  always_ff @(posedge clk_i) begin
    series_pair_q[0] <= QW'(series_pair[0]);
    series_pair_q[1] <= QW'(series_pair[1]);
    quotient_q       <= quotient[KT_SAMPLE_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  logic [KT_SAMPLE_W-1:0] value, value_q;
  logic invalid_q;
  logic low_q;

  assign value = !ok_q[11] ? '1 : quotient_q;

  always_ff @(posedge clk_i) begin
    value_q   <= value;
    invalid_q <= !ok_q[11];
    low_q     <= ok_q[11] && (value < thr_q[11]);
  end

  always_comb begin
    res_o         = '0;
    res_o.valid   = valid_q[Last];
    res_o.value   = value_q;
    res_o.invalid = invalid_q;
    res_o.low     = low_q;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_KNOWN(req_valid_known, req_i.valid)
  `KT_ASSERT_KNOWN(res_valid_known, res_o.valid)
  `KT_ASSERT(req_known, req_i.valid |-> !$isunknown(req_i))
  `KT_ASSERT(res_known, res_o.valid |-> !$isunknown(res_o))
  `KT_ASSERT(fixed_latency, req_i.valid |-> ##(Last) res_o.valid)
  `KT_ASSERT(invalid_result, res_o.valid && res_o.invalid |-> res_o.value == '1 && !res_o.low)
  `KT_ASSERT_ALWAYS(quotient_fits, !valid_q[10] || !quotient[ValueW-1])

  `KT_COVER(cover_low, res_o.valid && res_o.low)
  `KT_COVER(cover_invalid, res_o.valid && res_o.invalid)
  `KT_COVER(cover_back_to_back, req_i.valid && $past(req_i.valid))

endmodule
