// Reciprocals 1/(P+1) and 1/P by a seed table and one Newton step.
`include "kt_assert.svh"

module kt_recip
  import kt_pkg::*;
#(
    localparam int unsigned ManW   = 16,
    localparam int unsigned ShiftW = 5
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [ KT_CNT_W-1:0] count_i,      // P, the flow's packets before this one
    input  logic [KT_WEXP_W-1:0] wexp_i,       // k, already clamped to 8..12
    input  logic                 len_exact_i,  // use 1/(P+1), else 2^-k
    input  logic                 iat_exact_i,  // use 1/P, else 2^-k
    // r = man * 2^-(15 + shift), three cycles after valid_i
    output logic [     ManW-1:0] len_man_o,
    output logic [   ShiftW-1:0] len_shift_o,
    output logic [     ManW-1:0] iat_man_o,
    output logic [   ShiftW-1:0] iat_shift_o
);

  localparam int unsigned DivW = KT_CNT_W + 1;  // m up to 65536
  localparam int unsigned LeadW = 5;
  localparam int unsigned SeedW = 13;
  localparam int unsigned ProdW = 30;  // m * r0 in units of 2^-27, with sign room
  localparam int unsigned NewtW = 42;  // r0 * (2 - m * r0) in units of 2^-39, with sign room
  localparam int unsigned Lanes = 2;  // 0: 1/(P+1), 1: 1/P

  // ---------------------------------------------------------------------------
  // SEED TABLE
  // ---------------------------------------------------------------------------
  // Entry i holds z ~ 2^12 * 128 / (129 + 2i) as a top term 2^12 or 2^11 plus
  // at most two signed terms 2^shift. The table is generated from that rule.
  typedef struct packed {
    logic       on;
    logic       sub;
    logic [3:0] shift;
  } term_t;

  typedef struct packed {
    logic [SeedW-1:0] z;
    logic             top11;
    term_t            mid;
    term_t            low;
  } seed_t;

  localparam logic On = 1'b1;
  localparam logic Add = 1'b0;
  localparam logic Sub = 1'b1;
  localparam logic Top12 = 1'b0;
  localparam logic Top11 = 1'b1;
  localparam term_t None = '0;

  function automatic seed_t seed_entry(input logic [5:0] index);
    seed_t seed;
    unique case (index)
      6'd0: seed = {13'd4064, Top12, None, {On, Sub, 4'd5}};
      6'd1: seed = {13'd4000, Top12, {On, Sub, 4'd7}, {On, Add, 4'd5}};
      6'd2: seed = {13'd3936, Top12, {On, Sub, 4'd7}, {On, Sub, 4'd5}};
      6'd3: seed = {13'd3872, Top12, {On, Sub, 4'd8}, {On, Add, 4'd5}};
      6'd4: seed = {13'd3824, Top12, {On, Sub, 4'd8}, {On, Sub, 4'd4}};
      6'd5: seed = {13'd3776, Top12, {On, Sub, 4'd8}, {On, Sub, 4'd6}};
      6'd6: seed = {13'd3712, Top12, {On, Sub, 4'd9}, {On, Add, 4'd7}};
      6'd7: seed = {13'd3648, Top12, {On, Sub, 4'd9}, {On, Add, 4'd6}};
      6'd8: seed = {13'd3616, Top12, {On, Sub, 4'd9}, {On, Add, 4'd5}};
      6'd9: seed = {13'd3568, Top12, {On, Sub, 4'd9}, {On, Sub, 4'd4}};
      6'd10: seed = {13'd3520, Top12, {On, Sub, 4'd9}, {On, Sub, 4'd6}};
      6'd11: seed = {13'd3456, Top12, {On, Sub, 4'd9}, {On, Sub, 4'd7}};
      6'd12: seed = {13'd3456, Top12, {On, Sub, 4'd9}, {On, Sub, 4'd7}};
      6'd13: seed = {13'd3328, Top12, {On, Sub, 4'd10}, {On, Add, 4'd8}};
      6'd14: seed = {13'd3328, Top12, {On, Sub, 4'd10}, {On, Add, 4'd8}};
      6'd15: seed = {13'd3328, Top12, {On, Sub, 4'd10}, {On, Add, 4'd8}};
      6'd16: seed = {13'd3200, Top12, {On, Sub, 4'd10}, {On, Add, 4'd7}};
      6'd17: seed = {13'd3200, Top12, {On, Sub, 4'd10}, {On, Add, 4'd7}};
      6'd18: seed = {13'd3200, Top12, {On, Sub, 4'd10}, {On, Add, 4'd7}};
      6'd19: seed = {13'd3136, Top12, {On, Sub, 4'd10}, {On, Add, 4'd6}};
      6'd20: seed = {13'd3104, Top12, {On, Sub, 4'd10}, {On, Add, 4'd5}};
      6'd21: seed = {13'd3068, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd2}};
      6'd22: seed = {13'd3040, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd5}};
      6'd23: seed = {13'd3008, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd6}};
      6'd24: seed = {13'd2944, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd7}};
      6'd25: seed = {13'd2944, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd7}};
      6'd26: seed = {13'd2944, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd7}};
      6'd27: seed = {13'd2816, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd8}};
      6'd28: seed = {13'd2816, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd8}};
      6'd29: seed = {13'd2816, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd8}};
      6'd30: seed = {13'd2816, Top12, {On, Sub, 4'd10}, {On, Sub, 4'd8}};
      6'd31: seed = {13'd2688, Top11, {On, Add, 4'd9}, {On, Add, 4'd7}};
      6'd32: seed = {13'd2688, Top11, {On, Add, 4'd9}, {On, Add, 4'd7}};
      6'd33: seed = {13'd2688, Top11, {On, Add, 4'd9}, {On, Add, 4'd7}};
      6'd34: seed = {13'd2688, Top11, {On, Add, 4'd9}, {On, Add, 4'd7}};
      6'd35: seed = {13'd2624, Top11, {On, Add, 4'd9}, {On, Add, 4'd6}};
      6'd36: seed = {13'd2624, Top11, {On, Add, 4'd9}, {On, Add, 4'd6}};
      6'd37: seed = {13'd2576, Top11, {On, Add, 4'd9}, {On, Add, 4'd4}};
      6'd38: seed = {13'd2558, Top11, {On, Add, 4'd9}, {On, Sub, 4'd1}};
      6'd39: seed = {13'd2528, Top11, {On, Add, 4'd9}, {On, Sub, 4'd5}};
      6'd40: seed = {13'd2496, Top11, {On, Add, 4'd9}, {On, Sub, 4'd6}};
      6'd41: seed = {13'd2496, Top11, {On, Add, 4'd9}, {On, Sub, 4'd6}};
      6'd42: seed = {13'd2432, Top11, {On, Add, 4'd9}, {On, Sub, 4'd7}};
      6'd43: seed = {13'd2432, Top11, {On, Add, 4'd9}, {On, Sub, 4'd7}};
      6'd44: seed = {13'd2432, Top11, {On, Add, 4'd9}, {On, Sub, 4'd7}};
      6'd45: seed = {13'd2368, Top11, {On, Add, 4'd8}, {On, Add, 4'd6}};
      6'd46: seed = {13'd2368, Top11, {On, Add, 4'd8}, {On, Add, 4'd6}};
      6'd47: seed = {13'd2336, Top11, {On, Add, 4'd8}, {On, Add, 4'd5}};
      6'd48: seed = {13'd2336, Top11, {On, Add, 4'd8}, {On, Add, 4'd5}};
      6'd49: seed = {13'd2308, Top11, {On, Add, 4'd8}, {On, Add, 4'd2}};
      6'd50: seed = {13'd2288, Top11, {On, Add, 4'd8}, {On, Sub, 4'd4}};
      6'd51: seed = {13'd2272, Top11, {On, Add, 4'd8}, {On, Sub, 4'd5}};
      6'd52: seed = {13'd2240, Top11, {On, Add, 4'd8}, {On, Sub, 4'd6}};
      6'd53: seed = {13'd2240, Top11, {On, Add, 4'd8}, {On, Sub, 4'd6}};
      6'd54: seed = {13'd2208, Top11, {On, Add, 4'd7}, {On, Add, 4'd5}};
      6'd55: seed = {13'd2192, Top11, {On, Add, 4'd7}, {On, Add, 4'd4}};
      6'd56: seed = {13'd2175, Top11, {On, Add, 4'd7}, {On, Sub, 4'd0}};
      6'd57: seed = {13'd2160, Top11, {On, Add, 4'd7}, {On, Sub, 4'd4}};
      6'd58: seed = {13'd2144, Top11, {On, Add, 4'd7}, {On, Sub, 4'd5}};
      6'd59: seed = {13'd2120, Top11, {On, Add, 4'd6}, {On, Add, 4'd3}};
      6'd60: seed = {13'd2104, Top11, {On, Add, 4'd6}, {On, Sub, 4'd3}};
      6'd61: seed = {13'd2088, Top11, {On, Add, 4'd5}, {On, Add, 4'd3}};
      6'd62: seed = {13'd2072, Top11, {On, Add, 4'd5}, {On, Sub, 4'd3}};
      6'd63: seed = {13'd2056, Top11, None, {On, Add, 4'd3}};
      default: seed = '0;
    endcase
    return seed;
  endfunction

  function automatic logic [LeadW-1:0] lead_of(input logic [DivW-1:0] value);
    logic [LeadW-1:0] position;
    position = '0;
    for (int i = 0; i < DivW; i++) begin
      if (value[i]) begin
        position = LeadW'(i);
      end
    end
    return position;
  endfunction

  function automatic logic signed [ProdW-1:0] term_of(input term_t term,
                                                      input logic [ManW-1:0] value);
    logic signed [ProdW-1:0] shifted;
    shifted = $signed(ProdW'(value) << term.shift);
    if (!term.on) begin
      return '0;
    end
    return term.sub ? -shifted : shifted;
  endfunction

  function automatic logic signed [NewtW-1:0] newton_term(input term_t term,
                                                          input logic [ProdW-1:0] value);
    logic signed [NewtW-1:0] shifted;
    shifted = $signed(NewtW'(value) << term.shift);
    if (!term.on) begin
      return '0;
    end
    return term.sub ? shifted : -shifted;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE 0: NORMALIZE m TO [2^15, 2^16)
  // ---------------------------------------------------------------------------
  logic [DivW-1:0] divisor[Lanes];
  logic [ManW-1:0] norm_d[Lanes], norm_q[Lanes];
  logic [LeadW-1:0] lead_d[Lanes], lead_q[Lanes];
  logic [Lanes-1:0] exact_q[1:2];
  logic [KT_WEXP_W-1:0] wexp_q[1:2];
  logic valid_q[1:3];

  assign divisor[0] = DivW'(count_i) + 1'b1;
  assign divisor[1] = DivW'(count_i);

  for (genvar l = 0; l < Lanes; l++) begin : g_norm
    assign lead_d[l] = lead_of(divisor[l]);
    assign norm_d[l] = ManW'({divisor[l], (ManW - 1)'(0)} >> lead_d[l]);
  end

  always_ff @(posedge clk_i) begin
    norm_q    <= norm_d;
    lead_q    <= lead_d;
    exact_q[1] <= {iat_exact_i, len_exact_i};
    exact_q[2] <= exact_q[1];
    wexp_q[1] <= wexp_i;
    wexp_q[2] <= wexp_q[1];
  end

  // ---------------------------------------------------------------------------
  // CYCLE 1: m * r0
  // ---------------------------------------------------------------------------
  seed_t seed_q1[Lanes], seed_q2[Lanes];
  logic signed [ProdW-1:0] product_d[Lanes], product_q[Lanes];
  logic [LeadW-1:0] lead_q2[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_product
    logic signed [ProdW-1:0] top, mid, low;

    assign seed_q1[l] = seed_entry(norm_q[l][ManW-2-:6]);
    assign top = $signed(ProdW'(norm_q[l]) << (seed_q1[l].top11 ? 11 : 12));
    assign mid = term_of(seed_q1[l].mid, norm_q[l]);
    assign low = term_of(seed_q1[l].low, norm_q[l]);
    assign product_d[l] = top + mid + low;
  end

  always_ff @(posedge clk_i) begin
    product_q <= product_d;
    seed_q2   <= seed_q1;
    lead_q2   <= lead_q;
  end

  // ---------------------------------------------------------------------------
  // CYCLE 2: r0 * (2 - m * r0) AND RESULT SELECTION
  // ---------------------------------------------------------------------------
  // r0 * (2 - e) is z * 2^28 minus e times each term of z.
  logic [ManW-1:0] man_d[Lanes], man_q[Lanes];
  logic [ShiftW-1:0] shift_d[Lanes], shift_q[Lanes];
  logic signed [NewtW-1:0] newton[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_newton
    logic [ProdW-1:0] e;
    logic signed [NewtW-1:0] constant, top, mid, low;
    logic high;

    assign e = product_q[l];
    assign constant = $signed(NewtW'(seed_q2[l].z) << 28);
    assign top = -$signed(NewtW'(e) << (seed_q2[l].top11 ? 11 : 12));
    assign mid = newton_term(seed_q2[l].mid, e);
    assign low = newton_term(seed_q2[l].low, e);
    assign newton[l] = constant + top + mid + low;

    // The result lies in (2^37, 2^39), so its lead is bit 38 or 37
    assign high = newton[l][38];
    always_comb begin
      if (exact_q[2][l]) begin
        man_d[l]   = high ? newton[l][38-:ManW] : newton[l][37-:ManW];
        shift_d[l] = ShiftW'(lead_q2[l]) + (high ? ShiftW'(1) : ShiftW'(2));
      end else begin
        man_d[l]   = ManW'(1) << (ManW - 1);
        shift_d[l] = ShiftW'(wexp_q[2]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    man_q   <= man_d;
    shift_q <= shift_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[1] <= 1'b0;
      valid_q[2] <= 1'b0;
      valid_q[3] <= 1'b0;
    end else begin
      valid_q[1] <= valid_i;
      valid_q[2] <= valid_q[1];
      valid_q[3] <= valid_q[2];
    end
  end

  assign len_man_o   = man_q[0];
  assign len_shift_o = shift_q[0];
  assign iat_man_o   = man_q[1];
  assign iat_shift_o = shift_q[1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < Lanes; l++) begin : g_check
    // 2 - m * r0 stays positive, and r0 * (2 - m * r0) lies in (1/4, 1)
    `KT_ASSERT(newton_range,
               valid_q[2] && exact_q[2][l] |->
               product_q[l] > 0 && product_q[l] < (1 <<< 28)
               && newton[l] > 0 && newton[l][NewtW-1:39] == '0 && (newton[l][38] || newton[l][37]))
    // r = man * 2^-(15 + shift) with a normalized mantissa and shift >= 1 never exceeds one
    `KT_ASSERT(r_below_one, valid_q[3] |-> man_q[l][ManW-1] && shift_q[l] >= ShiftW'(1))
  end

endmodule
