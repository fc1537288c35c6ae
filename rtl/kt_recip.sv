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
  // r = man * 2^-(15 + shift), two cycles after valid_i and not registered
  output logic [     ManW-1:0] len_man_o,
  output logic [   ShiftW-1:0] len_shift_o,
  output logic [     ManW-1:0] iat_man_o,
  output logic [   ShiftW-1:0] iat_shift_o
);

  localparam int unsigned DivW = KT_CNT_W + 1;  // m up to 65536
  localparam int unsigned LeadW = 5;
  localparam int unsigned SeedW = 13;
  localparam int unsigned NewtW = 42;  // r0 * (2 - m * r0) in units of 2^-39, with sign room
  localparam int unsigned PartShiftW = 5;
  localparam int unsigned Parts = 6;  // terms of n * z^2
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
    logic  top11;
    term_t mid;
    term_t low;
  } shape_t;

  typedef struct packed {
    logic [SeedW-1:0] z;
    shape_t           shape;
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

  function automatic logic signed [SeedW+1:0] term_value(input term_t term);
    logic signed [SeedW+1:0] power, value;
    power = (SeedW + 2)'(1) <<< term.shift;
    value = '0;
    if (term.on) begin
      value = term.sub ? -power : power;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // NEWTON TABLE
  // ---------------------------------------------------------------------------
  // r0 * (2 - m * r0) is w = z * 2^28 - n * z^2. With z = a + b + c, n * z^2
  // is n times the six terms a^2, b^2, c^2, 2ab, 2ac and 2bc, each a signed
  // power of two. So w is a constant of the entry plus six shifted copies of
  // n, and only its final add has a carry chain. A part that is subtracted
  // enters inverted, and the constant adds one for it.
  typedef struct packed {
    logic                  on;
    logic                  invert;
    logic [PartShiftW-1:0] shift;
  } part_t;

  typedef struct packed {
    logic [NewtW-1:0]  base;
    part_t [Parts-1:0] part;
  } newton_t;

  // A function of the 6-bit index only, so synthesis builds it as a table
  function automatic newton_t newton_entry(input logic [5:0] index);
    newton_t entry;
    seed_t seed;
    term_t [2:0] term;
    int k;
    seed = seed_entry(index);
    term[0] = '{on: 1'b1, sub: 1'b0, shift: seed.shape.top11 ? 4'd11 : 4'd12};
    term[1] = seed.shape.mid;
    term[2] = seed.shape.low;
    entry.base = NewtW'(seed.z) << 28;
    k = 0;
    for (int i = 0; i < 3; i++) begin
      for (int j = i; j < 3; j++) begin
        part_t part;
        part.on = term[i].on && term[j].on;
        part.invert = term[i].sub == term[j].sub;
        part.shift = PartShiftW'(term[i].shift) + PartShiftW'(term[j].shift)
            + ((i == j) ? PartShiftW'(0) : PartShiftW'(1));
        if (part.on && part.invert) begin
          entry.base = entry.base + NewtW'(1);
        end
        entry.part[k] = part;
        k++;
      end
    end
    return entry;
  endfunction

  function automatic logic [NewtW-1:0] part_of(input part_t part, input logic [ManW-1:0] value);
    logic [NewtW-1:0] shifted, result;
    shifted = NewtW'(value) << part.shift;
    result  = '0;
    if (part.on) begin
      result = part.invert ? ~shifted : shifted;
    end
    return result;
  endfunction

  // Three operands to a sum word and a carry word of the same total
  function automatic logic [1:0][NewtW-1:0] compress(
      input logic [NewtW-1:0] a, input logic [NewtW-1:0] b, input logic [NewtW-1:0] c);
    return {(a & b | a & c | b & c) << 1, a ^ b ^ c};
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE 0: NORMALIZE m TO [2^15, 2^16) AND READ THE NEWTON TABLE
  // ---------------------------------------------------------------------------
  logic [DivW-1:0] divisor[Lanes];
  logic [ManW-1:0] norm_d[Lanes], norm_q[Lanes];
  logic [LeadW-1:0] lead_d[Lanes], lead_q[Lanes];
  newton_t entry_d[Lanes], entry_q[Lanes];
  logic [Lanes-1:0] exact_q[1:2];
  logic [KT_WEXP_W-1:0] wexp_q[1:2];
  logic valid_q[1:2];

  assign divisor[0] = DivW'(count_i) + 1'b1;
  assign divisor[1] = DivW'(count_i);

  for (genvar l = 0; l < Lanes; l++) begin : g_norm
    assign lead_d[l]  = lead_of(divisor[l]);
    assign norm_d[l]  = ManW'({divisor[l], (ManW - 1)'(0)} >> lead_d[l]);
    assign entry_d[l] = newton_entry(norm_d[l][ManW-2-:6]);
  end

  always_ff @(posedge clk_i) begin
    norm_q     <= norm_d;
    lead_q     <= lead_d;
    entry_q    <= entry_d;
    exact_q[1] <= {iat_exact_i, len_exact_i};
    exact_q[2] <= exact_q[1];
    wexp_q[1]  <= wexp_i;
    wexp_q[2]  <= wexp_q[1];
  end

  // ---------------------------------------------------------------------------
  // CYCLE 1: w AS SUM AND CARRY WORDS
  // ---------------------------------------------------------------------------
  logic [NewtW-1:0] sum_q[Lanes], carry_q[Lanes];
  logic [LeadW-1:0] lead_q2[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_parts
    logic [NewtW-1:0] part[Parts];
    logic [1:0][NewtW-1:0] level1[2], level2, level3, level4;

    for (genvar k = 0; k < Parts; k++) begin : g_part
      assign part[k] = part_of(entry_q[l].part[k], norm_q[l]);
    end

    assign level1[0] = compress(part[0], part[1], part[2]);
    assign level1[1] = compress(part[3], part[4], part[5]);
    assign level2 = compress(level1[0][0], level1[0][1], level1[1][0]);
    assign level3 = compress(level1[1][1], entry_q[l].base, level2[0]);
    assign level4 = compress(level3[0], level3[1], level2[1]);

    always_ff @(posedge clk_i) begin
      sum_q[l]   <= level4[0];
      carry_q[l] <= level4[1];
    end
  end

  always_ff @(posedge clk_i) begin
    lead_q2 <= lead_q;
  end

  // ---------------------------------------------------------------------------
  // CYCLE 2: w AND RESULT SELECTION
  // ---------------------------------------------------------------------------
  // The table keeps w at or above 2^38 for every n, so lw is always -1 and R
  // is bits 38:23 of w.
  logic [ManW-1:0] man[Lanes];
  logic [ShiftW-1:0] shift[Lanes];
  logic [NewtW-1:0] newton[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_newton
    assign newton[l] = sum_q[l] + carry_q[l];

    always_comb begin
      if (exact_q[2][l]) begin
        man[l]   = newton[l][38-:ManW];
        shift[l] = ShiftW'(lead_q2[l]) + ShiftW'(1);
      end else begin
        man[l]   = ManW'(1) << (ManW - 1);
        shift[l] = ShiftW'(wexp_q[2]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[1] <= 1'b0;
      valid_q[2] <= 1'b0;
    end else begin
      valid_q[1] <= valid_i;
      valid_q[2] <= valid_q[1];
    end
  end

  assign len_man_o   = man[0];
  assign len_shift_o = shift[0];
  assign iat_man_o   = man[1];
  assign iat_shift_o = shift[1];

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  for (genvar l = 0; l < Lanes; l++) begin : g_check
    seed_t seed;
    logic signed [SeedW+1:0] seed_top, seed_sum;

    assign seed = seed_entry(norm_q[l][ManW-2-:6]);
    assign seed_top = (SeedW + 2)'(1) <<< (seed.shape.top11 ? 11 : 12);
    assign seed_sum = seed_top + term_value(seed.shape.mid) + term_value(seed.shape.low);

    // The terms of each table entry add up to its z
    `KT_ASSERT(seed_terms, valid_q[1] |-> seed_sum == $signed({2'b0, seed.z}))
    // 2 - m * r0 stays positive, and r0 * (2 - m * r0) lies in [2^38, 2^39)
    `KT_ASSERT(newton_range,
               valid_q[2] && exact_q[2][l] |-> newton[l][NewtW-1:39] == '0 && newton[l][38])
    // r = man * 2^-(15 + shift) with a normalized mantissa and shift >= 1 never exceeds one
    `KT_ASSERT(r_below_one, valid_q[2] |-> man[l][ManW-1] && shift[l] >= ShiftW'(1))
  end

endmodule
