// Running mean and variance of packet length and inter-arrival time.
`include "kt_assert.svh"

module kt_feature_alu
  import kt_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  kt_alu_op_t  op_i,
  input  kt_stats_t   stats_i,
  output kt_alu_res_t res_o
);

  // ---------------------------------------------------------------------------
  // SCHEDULE
  // ---------------------------------------------------------------------------
  // ALU cycle 0 is the cycle op_i is valid. Both features run the same
  // schedule, length on multiplier A and IAT on multiplier B. The three
  // products of an op fall in three different slot phases, and each state
  // loop closes in three cycles, so an op three cycles behind reads its
  // predecessor's state from a register: the base at MeanSrc, the step at
  // MeanUse, the mean at MeanRead and the variance at VarUse.
  //
  // The shifted product (the step) is registered before it is added, so the
  // new mean is ready one cycle after the next op of the flow forms its delta.
  // That op starts from x - base and folds the step into its own delta add.
  // The step already holds the rounding of the mean update, so this gives
  // exactly x - mean'.
  //
  // Multiplier operands are chosen and registered in the cycle before each
  // product. Every product is registered as it leaves the multiplier, and
  // that of DiffMul is also registered shifted onto the variance grid.
  localparam int unsigned Last = KT_ALU_LAT;
  localparam int unsigned MeanSrc = 1;  // x - mean against the source, both signs
  localparam int unsigned RecipOut = 2;  // reciprocal captured
  localparam int unsigned MeanUse = 2;  // delta = x - mean, normalized
  localparam int unsigned MeanMul = 3;  // delta * r
  localparam int unsigned MeanRead = 3;  // prior mean and base
  localparam int unsigned MeanStep = 4;  // step = +-|delta| * r, shifted and dithered
  localparam int unsigned MeanAdd = 5;  // mean' = base + step
  localparam int unsigned MeanOut = 6;  // mean' in a register
  localparam int unsigned Delta2 = 6;  // delta2 = x - mean', normalized one stage later
  localparam int unsigned VarMul = 8;  // delta * delta2
  localparam int unsigned VarUse = 9;  // p - var on a common grid
  localparam int unsigned DiffMul = 10;  // (p - var) * r, shifted
  localparam int unsigned VarAdd = 11;  // var' = var + (p - var) * r, added and normalized
  localparam int unsigned Features = 2;  // 0: length, 1: IAT

  if (MeanMul % KT_SLOT == VarMul % KT_SLOT || MeanMul % KT_SLOT == DiffMul % KT_SLOT
      || VarMul % KT_SLOT == DiffMul % KT_SLOT) begin : g_phase_clash
    $error("two products of one op share a slot phase");
  end
  if (MeanRead + 1 != MeanSrc + KT_SLOT || MeanStep + 1 != MeanUse + KT_SLOT
      || MeanOut - MeanRead != KT_SLOT || MeanAdd + 1 != MeanOut || Last - VarUse != KT_SLOT
      || VarAdd + 1 != Last) begin : g_loop
    $error("a state loop is not one slot long");
  end
  if (RecipOut + 1 != MeanMul || MeanUse + 1 != MeanMul || Delta2 + 2 != VarMul
      || VarUse + 1 != DiffMul) begin : g_operands
    $error("an operand is not formed in the cycle before its product");
  end

  // ---------------------------------------------------------------------------
  // WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned MeanW = KT_MEAN_W;
  localparam int unsigned SampleW = KT_SAMPLE_W;
  localparam int unsigned FracW = KT_MEAN_FRAC_W;
  localparam int unsigned MagW = MeanW;  // |x - mean| < 2^33
  localparam int unsigned GapW = MeanW + 1;  // x * 2^17 - mean, signed
  localparam int unsigned StepW = MeanW + 2;  // twice a mean or gap, and a rounding bit
  localparam int unsigned LeadW = 6;
  localparam int unsigned LowW = 18;  // lower part of the carry-select sums of delta
  localparam int unsigned SplitW = 14;  // lower part of the carry-select variance sum
  localparam int unsigned ManW = 16;  // multiplier operands
  localparam int unsigned ProdW = 2 * ManW;
  localparam int unsigned RShiftW = 5;  // r = R * 2^-(15 + shift)
  localparam int unsigned ExpW = KT_VAR_EXP_W;
  localparam int unsigned VManW = KT_VAR_MAN_W;
  localparam int unsigned OffW = 8;  // signed exponent offsets
  localparam int unsigned BiasW = ExpW + 1;  // exponent before saturation
  localparam int unsigned Guard = 8;  // bits below the variance result grid
  localparam int unsigned GridW = VManW + Guard;  // variance sum on that grid
  localparam int unsigned SumW = GridW + 2;
  localparam int unsigned ExpMax = (1 << ExpW) - 1;
  localparam int unsigned FineW = 12;  // bits of the mean increment below the last place
  localparam int unsigned FineStepW = ProdW + FineW;
  localparam int unsigned DitherW = 64;
  localparam int unsigned MeanDitherW = FineW;
  localparam int unsigned VarDitherW = Guard;
  localparam logic [DitherW-1:0] DitherSeed = 64'h9E37_79B9_7F4A_7C15;

  typedef struct packed {
    logic             neg;
    logic             zero;
    logic [LeadW-1:0] lead;
    logic [ManW-1:0]  man;
  } delta_t;

  typedef struct packed {
    logic             neg;
    logic             zero;
    logic [LeadW-1:0] lead;
    logic [MagW-1:0]  magnitude;
  } delta_raw_t;

  function automatic logic [LeadW-1:0] lead_of(input logic [MagW-1:0] magnitude);
    logic [LeadW-1:0] lead;
    lead = '0;
    for (int i = 0; i < MagW; i++) begin
      if (magnitude[i]) begin
        lead = LeadW'(i);
      end
    end
    return lead;
  endfunction

  // D = x * 2^17 - mean as sign, lead and magnitude, from D and -D. Both
  // leads are found before the sign is known.
  function automatic delta_raw_t scan_of(input logic [GapW-1:0] gap,
                                         input logic [MagW-1:0] gap_neg);
    delta_raw_t raw;
    raw.neg = gap[GapW-1];
    raw.zero = (gap == '0);
    raw.magnitude = raw.neg ? gap_neg : gap[MagW-1:0];
    raw.lead = raw.neg ? lead_of(gap_neg) : lead_of(gap[MagW-1:0]);
    return raw;
  endfunction

  // The 16-bit mantissa of D, its top bit set
  function automatic logic [ManW-1:0] man_of(input logic [MagW-1:0] magnitude,
                                             input logic [LeadW-1:0] lead);
    return ManW'({magnitude, (ManW - 1)'(0)} >> lead);
  endfunction

  // The same, normalized. D and -D are each normalized in full, and the sign
  // only picks one of them at the end.
  function automatic delta_t delta_of(input logic [GapW-1:0] gap, input logic [MagW-1:0] gap_neg);
    delta_t delta;
    logic [LeadW-1:0] lead_up, lead_down;
    lead_up = lead_of(gap[MagW-1:0]);
    lead_down = lead_of(gap_neg);
    delta.neg = gap[GapW-1];
    delta.zero = (gap == '0);
    delta.lead = delta.neg ? lead_down : lead_up;
    delta.man = delta.neg ? man_of(gap_neg, lead_down) : man_of(gap[MagW-1:0], lead_up);
    return delta;
  endfunction

  function automatic logic [ExpW-1:0] exp_floor(input logic [ExpW-1:0] exp);
    return (exp == '0) ? ExpW'(1) : exp;
  endfunction

  // a + b + carry through a Kogge-Stone carry network. The late sums are
  // written as logic, because synthesis builds + as the smallest adder its
  // estimate allows, and that ripple chain misses the clock before repair.
  function automatic logic [StepW-1:0] lookahead_sum(input logic [StepW-1:0] a,
                                                     input logic [StepW-1:0] b, input logic carry);
    logic [StepW-1:0] generate_word, propagate_word;
    generate_word = a & b;
    propagate_word = a ^ b;
    generate_word[0] = generate_word[0] | (propagate_word[0] & carry);
    for (int span = 1; span < StepW; span *= 2) begin
      generate_word  = generate_word | (propagate_word & (generate_word << span));
      propagate_word = propagate_word & (propagate_word << span);
    end
    return a ^ b ^ {generate_word[StepW-2:0], carry};
  endfunction

  // ---------------------------------------------------------------------------
  // CONTROL
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    kt_alu_kind_e        kind;
    logic [KT_FWD_W-1:0] fwd;
    logic [Features-1:0] first;  // c <= 0: mean' = x, var' = 0
  } ctrl_t;

  ctrl_t ctrl_d, ctrl_q[1:Last];
  logic [KT_WEXP_W-1:0] wexp;
  logic [ Features-1:0] exact;
  logic [1:0] slot_q, slot_now;
  logic seen_q;  // an op has aligned the slot phase
  logic mul_var_q, mul_diff_q;  // operands for VarMul or DiffMul are chosen in this cycle
  logic var_next_q;  // the op at VarUse takes the variance of the op one slot ahead

  // Switch exponent and phase of each feature (length c = P, IAT c = P - 1)
  always_comb begin
    wexp = op_i.wexp;
    if (op_i.wexp < KT_WEXP_W'(KT_WEXP_MIN)) begin
      wexp = KT_WEXP_W'(KT_WEXP_MIN);
    end else if (op_i.wexp > KT_WEXP_W'(KT_WEXP_MAX)) begin
      wexp = KT_WEXP_W'(KT_WEXP_MAX);
    end
    ctrl_d.valid = op_i.valid;
    ctrl_d.kind  = op_i.valid ? op_i.kind : ALU_PASS;
    ctrl_d.fwd   = op_i.valid ? op_i.fwd : '0;
    ctrl_d.first = {op_i.count <= KT_CNT_W'(1), op_i.count == '0};
    exact[0]     = !ctrl_d.first[0] && ((op_i.count >> wexp) == '0);
    exact[1]     = !ctrl_d.first[1] && ((op_i.count - 1'b1) >> wexp) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= Last; s++) begin
        ctrl_q[s] <= '0;
      end
    end else begin
      ctrl_q[1] <= ctrl_d;
      for (int s = 2; s <= Last; s++) begin
        ctrl_q[s] <= ctrl_q[s-1];
      end
    end
  end

  // Slot phase, aligned by every op
  assign slot_now = op_i.valid ? 2'd0 : slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
      seen_q <= 1'b0;
    end else begin
      slot_q <= (slot_now == 2'd2) ? 2'd0 : slot_now + 2'd1;
      seen_q <= seen_q || op_i.valid;
    end
  end

  // Rounding dither, one xorshift step per update op. The op takes the word
  // before the step.
  logic [DitherW-1:0] dither_q, dither_next;

  always_comb begin
    dither_next = dither_q ^ (dither_q << 13);
    dither_next = dither_next ^ (dither_next >> 7);
    dither_next = dither_next ^ (dither_next << 17);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dither_q <= DitherSeed;
    end else if (op_i.valid && op_i.kind == ALU_UPDATE) begin
      dither_q <= dither_next;
    end
  end

  // Selects decoded a cycle early, so the operand registers and the variance
  // read do not wait for them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_var_q  <= 1'b0;
      mul_diff_q <= 1'b1;
      var_next_q <= 1'b0;
    end else begin
      mul_var_q  <= ctrl_q[VarMul-2].valid && !ctrl_q[MeanMul-2].valid;
      mul_diff_q <= !ctrl_q[VarMul-2].valid && !ctrl_q[MeanMul-2].valid;
      var_next_q <= ctrl_q[VarUse-1].fwd == KT_FWD_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // RECIPROCALS, CAPTURED AT THE END OF RecipOut
  // ---------------------------------------------------------------------------
  logic [ManW-1:0] recip_man[Features];
  logic [RShiftW-1:0] recip_shift[Features];

  kt_recip u_recip (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (op_i.valid),
    .count_i    (op_i.count),
    .wexp_i     (wexp),
    .len_exact_i(exact[0]),
    .iat_exact_i(exact[1]),
    .len_man_o  (recip_man[0]),
    .len_shift_o(recip_shift[0]),
    .iat_man_o  (recip_man[1]),
    .iat_shift_o(recip_shift[1])
  );

  // ---------------------------------------------------------------------------
  // SLOT REGISTERS
  // ---------------------------------------------------------------------------
  // A value that lives longer than a slot moves once per slot, also through
  // empty slots. Captured as its op leaves stage C, it sits in element j
  // during stages C + 1 + 3j to C + 3 + 3j, and the elements past Last are
  // the forwarding history.
  function automatic int unsigned slot_of(input int unsigned stage, input int unsigned capture);
    return (stage - capture - 1) / KT_SLOT;
  endfunction

  logic [KT_SLOT-1:0] at_phase;  // ops are at the stages of this phase, mod 3

  assign at_phase = KT_SLOT'(1) << slot_now;

  // ---------------------------------------------------------------------------
  // OP INPUTS
  // ---------------------------------------------------------------------------
  logic [SampleW-1:0] sample_q[slot_of(Delta2, 0)+1][Features];
  logic [MeanW-1:0] stats_mean_q[Features];
  kt_var_t stats_var_q[slot_of(VarMul, 0)+1][Features];
  logic [MeanDitherW-1:0] mean_dither_q[slot_of(MeanStep, 0)+1][Features];
  logic [VarDitherW-1:0] var_dither_q[slot_of(DiffMul, 0)+1][Features];

  always_ff @(posedge clk_i) begin
    stats_mean_q[0] <= stats_i.len_mean;
    stats_mean_q[1] <= stats_i.iat_mean;
    if (at_phase[0]) begin
      sample_q[0][0]    <= op_i.len;
      sample_q[0][1]    <= op_i.iat;
      stats_var_q[0][0] <= stats_i.len_var;
      stats_var_q[0][1] <= stats_i.iat_var;
      for (int f = 0; f < Features; f++) begin
        mean_dither_q[0][f] <= dither_q[DitherW-1-f*(MeanDitherW+VarDitherW)-:MeanDitherW];
        var_dither_q[0][f]  <= dither_q[DitherW-1-MeanDitherW-f*(MeanDitherW+VarDitherW)-:VarDitherW];
      end
      for (int j = 1; j <= slot_of(Delta2, 0); j++) begin
        sample_q[j] <= sample_q[j-1];
      end
      for (int j = 1; j <= slot_of(VarMul, 0); j++) begin
        stats_var_q[j] <= stats_var_q[j-1];
      end
      for (int j = 1; j <= slot_of(MeanStep, 0); j++) begin
        mean_dither_q[j] <= mean_dither_q[j-1];
      end
      for (int j = 1; j <= slot_of(DiffMul, 0); j++) begin
        var_dither_q[j] <= var_dither_q[j-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FEATURE DATAPATHS
  // ---------------------------------------------------------------------------
  logic [MeanW-1:0] mean_out[Features], mean_prior_out[Features];
  kt_var_t var_out[Features], var_prior_out[Features];
  logic [Features-1:0] var_sum_neg, var_sum_high, var_norm_short, var_exp_high;

  for (genvar f = 0; f < Features; f++) begin : g_feature
    // Slot registers, by capture stage
    delta_t delta_q[slot_of(VarMul, MeanUse)+1];
    logic [MeanW-1:0] mean_prior_q[slot_of(Last, MeanRead)+1];
    logic [ManW-1:0] r_man_q[slot_of(DiffMul-1, RecipOut)+1];
    logic [RShiftW-1:0] r_shift_q[slot_of(VarUse, RecipOut)+1];
    logic [MeanW-1:0] mean_new_q[slot_of(MeanSrc + KT_SLOT * KT_FWD_MAX, MeanAdd)+1];
    logic [MeanW-1:0] mean_pre_q;  // MeanSrc to MeanRead, fwd other than 1
    logic [MeanW-1:0] base_q;  // MeanRead to MeanAdd
    logic [GapW-1:0] gap2_q;  // x * 2^17 - mean', Delta2 to VarMul
    logic [MagW-1:0] gap2_neg_q;
    logic signed [OffW-1:0] k_q;  // ld + ld2 - 1, Delta2 + 1 to VarUse
    logic p_zero_q;
    logic diff_neg_q;  // VarUse to Last
    logic [BiasW-1:0] exp0_q;  // G + 51
    kt_var_t var_prior_q;
    kt_var_t var_new_q[slot_of(VarMul + KT_SLOT * KT_FWD_MAX, VarAdd)+1];

    // Registers read one stage later
    logic [ManW-1:0] mul_a_q, mul_b_q;
    logic [RShiftW-1:0] diff_shift_q;  // qg = Q * 2^-shift, VarUse to DiffMul
    logic [  GridW-1:0] diff_grid_q;  // qg, inverted for p < var, DiffMul to VarAdd
    logic [  ProdW-1:0] product_q;
    logic [GapW-1:0] gap_q, gap_neg_q;  // x * 2^17 - source, both signs
    logic [OffW-1:0] fine_shift_q;  // increment in units of 2^-29 = product * 2^(12 - shift)
    logic [StepW-1:0] step_q;
    logic [StepW-1:0] handoff_q;  // the step, if the next op takes it
    kt_var_t var_pre_q;
    logic signed [OffW-1:0] u_pre_q;
    logic signed [OffW-1:0] var_shift_q;  // vg = f * 2^var_shift
    logic [GridW-1:0] var_grid_q;
    logic signed [OffW-1:0] u_cand_q[4];
    logic [BiasW-1:0] exp_cand_q[4];  // exponent after a normalization shift of 0 to 3
    logic [3:0] floor_q;  // a shift of this many places reaches the exponent floor
    logic [1:0] floor_shift_q;  // the shift that stops at the floor
    logic signed [OffW-1:0] u_zero_q, u_pass_q;
    logic signed [OffW-1:0] u_new_q;  // offset of the result against the next op's p

    assign mean_out[f] = mean_new_q[slot_of(Last, MeanAdd)];
    assign mean_prior_out[f] = mean_prior_q[slot_of(Last, MeanRead)];
    assign var_out[f] = var_new_q[0];
    assign var_prior_out[f] = var_prior_q;

    // MULTIPLIER (A for length, B for IAT)
    // One operand pair per cycle: an op is at MeanMul, VarMul or DiffMul,
    // never two, because those stages lie in different slot phases. The
    // operands are chosen and registered in the cycle before.
    logic [ManW-1:0] mul_a, mul_b, diff_abs;
    logic [  ProdW-1:0] product;
    logic [RShiftW-1:0] diff_shift;
    delta_t delta_use, delta_var;  // the lead of delta_var is not needed at VarMul
    logic [ ManW-1:0] delta2_man;
    logic [LeadW-1:0] lead_var_unused;

    assign delta_var = delta_q[slot_of(VarMul-1, MeanUse)];
    assign lead_var_unused = delta_var.lead;

    always_comb begin
      mul_a = '0;
      mul_b = '0;
      if (ctrl_q[MeanMul-1].valid) begin
        mul_a |= delta_use.man;
        mul_b |= recip_man[f];
      end
      if (mul_var_q) begin
        mul_a |= delta_var.man;
        mul_b |= delta2_man;
      end
      if (mul_diff_q) begin
        mul_a |= diff_abs;
        mul_b |= r_man_q[slot_of(DiffMul-1, RecipOut)];
      end
    end

    kt_mul #(
        .AWidth(ManW),
        .BWidth(ManW)
    ) u_mul (
      .a_i      (mul_a_q),
      .b_i      (mul_b_q),
      .addend_i ('0),
      .product_o(product)
    );

    always_ff @(posedge clk_i) begin
      mul_a_q   <= mul_a;
      mul_b_q   <= mul_b;
      product_q <= product;
    end

    // STAGE MeanSrc: x - mean against the stored, forwarded or base mean
    logic [MeanW-1:0] mean_src, scaled_src;

    assign scaled_src = {sample_q[slot_of(MeanSrc, 0)][f], FracW'(0)};

    always_comb begin
      unique case (ctrl_q[MeanSrc].fwd)
        KT_FWD_W'(1): mean_src = base_q;
        KT_FWD_W'(2): mean_src = mean_new_q[slot_of(MeanSrc+2*KT_SLOT, MeanAdd)];
        KT_FWD_W'(3): mean_src = mean_new_q[slot_of(MeanSrc+3*KT_SLOT, MeanAdd)];
        KT_FWD_W'(4): mean_src = mean_new_q[slot_of(MeanSrc+4*KT_SLOT, MeanAdd)];
        KT_FWD_W'(5): mean_src = mean_new_q[slot_of(MeanSrc+5*KT_SLOT, MeanAdd)];
        default:      mean_src = stats_mean_q[f];
      endcase
    end

    always_ff @(posedge clk_i) begin
      gap_q <= GapW'(lookahead_sum(StepW'({1'b0, scaled_src}), StepW'(~{1'b0, mean_src}), 1'b1));
      gap_neg_q <= GapW'(lookahead_sum(
          StepW'({1'b0, mean_src}), StepW'(~{1'b0, scaled_src}), 1'b1
      ));
      if (at_phase[MeanSrc%KT_SLOT]) begin
        mean_pre_q <= mean_src;
      end
    end

    // STAGE MeanUse: delta = x - mean, with the predecessor's step for fwd = 1.
    // Twice delta and minus delta, plus a half, are carry-select sums: the
    // upper part is formed for both carries out of the lower part, and each
    // of the four candidates is normalized before the carries pick one. The
    // whole add would leave too little of the cycle for the normalization.
    logic [LowW:0] up_low, down_low;  // with the carry out
    logic [StepW-1:0] up_sum[2], down_sum[2];  // by that carry
    logic [1:0] up_neg, up_zero;
    logic [LeadW-1:0] up_lead[2], down_lead[2];
    logic [ManW-1:0] up_man[2], down_man[2];
    logic up_carry, down_carry;
    logic [3:0] use_unused;

    assign up_low = (LowW + 1)'(lookahead_sum(
        StepW'({gap_q[LowW-2:0], 1'b1}), StepW'({~handoff_q[LowW-1:0]}), 1'b0
    ));
    assign down_low = (LowW + 1)'(lookahead_sum(
        StepW'({gap_neg_q[LowW-2:0], 1'b1}), StepW'(handoff_q[LowW-1:0]), 1'b0
    ));
    assign up_carry = up_low[LowW];
    assign down_carry = down_low[LowW];

    for (genvar c = 0; c < 2; c++) begin : g_carry
      assign up_sum[c][LowW-1:0] = up_low[LowW-1:0];
      assign down_sum[c][LowW-1:0] = down_low[LowW-1:0];
      assign up_sum[c][StepW-1:LowW] = (StepW - LowW)'(lookahead_sum(
          StepW'(gap_q[GapW-1:LowW-1]), StepW'(~handoff_q[StepW-1:LowW]), 1'(c)
      ));
      assign down_sum[c][StepW-1:LowW] = (StepW - LowW)'(lookahead_sum(
          StepW'(gap_neg_q[GapW-1:LowW-1]), StepW'(handoff_q[StepW-1:LowW]), 1'(c)
      ));
      assign up_neg[c] = up_sum[c][StepW-1];
      assign up_zero[c] = (up_sum[c][StepW-1:1] == '0);
      assign up_lead[c] = lead_of(up_sum[c][MagW:1]);
      assign down_lead[c] = lead_of(down_sum[c][MagW:1]);
      assign up_man[c] = man_of(up_sum[c][MagW:1], up_lead[c]);
      assign down_man[c] = man_of(down_sum[c][MagW:1], down_lead[c]);
      assign use_unused[2*c+:2] = {up_sum[c][0], down_sum[c][StepW-1]};
    end

    always_comb begin
      delta_use.neg  = up_neg[up_carry];
      delta_use.zero = up_zero[up_carry];
      delta_use.lead = delta_use.neg ? down_lead[down_carry] : up_lead[up_carry];
      delta_use.man  = delta_use.neg ? down_man[down_carry] : up_man[up_carry];
    end

    always_ff @(posedge clk_i) begin
      if (at_phase[MeanUse%KT_SLOT]) begin
        delta_q[0] <= delta_use;
        for (int j = 1; j <= slot_of(VarMul, MeanUse); j++) begin
          delta_q[j] <= delta_q[j-1];
        end
      end
    end

    // STAGE RecipOut: reciprocal captured for the three products.
    // STAGE MeanMul: delta * r on the multiplier, step shift alongside.
    // STAGE MeanRead: prior mean, and the base that the step is added to.
    logic [MeanW-1:0] mean_prior, base;
    logic [SampleW-1:0] sample_read;
    logic [RShiftW-1:0] r_shift_mul;
    logic [  LeadW-1:0] lead_mul;

    assign r_shift_mul = r_shift_q[slot_of(MeanMul, RecipOut)];
    assign lead_mul = delta_q[slot_of(MeanMul, MeanUse)].lead;

    localparam int unsigned MeanNext = slot_of(MeanRead + KT_SLOT, MeanAdd);  // fwd = 1

    assign mean_prior  = (ctrl_q[MeanRead].fwd == KT_FWD_W'(1)) ? mean_new_q[MeanNext] : mean_pre_q;
    assign sample_read = sample_q[slot_of(MeanRead, 0)][f];

    always_comb begin
      base = mean_prior;
      if (ctrl_q[MeanRead].kind == ALU_PASS) begin
        base = mean_prior;
      end else if (ctrl_q[MeanRead].kind == ALU_INIT) begin
        base = (f == 0) ? {sample_read, FracW'(0)} : '0;
      end else if (ctrl_q[MeanRead].first[f]) begin
        base = {sample_read, FracW'(0)};
      end
    end

    always_ff @(posedge clk_i) begin
      fine_shift_q <= OffW'(r_shift_mul) + OffW'(30) - OffW'(lead_mul);
      if (at_phase[RecipOut%KT_SLOT]) begin
        r_man_q[0]   <= recip_man[f];
        r_shift_q[0] <= recip_shift[f];
        for (int j = 1; j <= slot_of(DiffMul - 1, RecipOut); j++) begin
          r_man_q[j] <= r_man_q[j-1];
        end
        for (int j = 1; j <= slot_of(VarUse, RecipOut); j++) begin
          r_shift_q[j] <= r_shift_q[j-1];
        end
      end
      if (at_phase[MeanRead%KT_SLOT]) begin
        base_q <= base;
        mean_prior_q[0] <= mean_prior;
        for (int j = 1; j <= slot_of(Last, MeanRead); j++) begin
          mean_prior_q[j] <= mean_prior_q[j-1];
        end
      end
    end

    // STAGE MeanStep: step = +-|delta| * r to twelve bits below the last place
    // of the mean, kept as the whole part over the carry of the dithered
    // fraction. A negative step is inverted, and the set bit below the dither
    // makes up the one that the inversion drops. Only an update past the
    // first sample moves the mean.
    logic [FineStepW-1:0] fine_step;  // |delta| * r in units of 2^-29
    logic [FineW:0] fine_low;
    logic [FineW+1:0] fine_sum;  // carry of the dithered fraction on top
    logic [StepW-1:0] step;
    logic step_neg, stepping, fine_unused;

    assign fine_step = {product_q, FineW'(0)} >> fine_shift_q;
    assign step_neg = delta_q[slot_of(MeanStep, MeanUse)].neg;
    assign fine_low = step_neg ? {~fine_step[FineW-1:0], 1'b1} : {fine_step[FineW-1:0], 1'b0};
    assign fine_sum = {1'b0, mean_dither_q[slot_of(MeanStep, 0)][f], 1'b1} + {1'b0, fine_low};
    assign fine_unused = ^fine_sum[FineW:0];
    assign stepping = ctrl_q[MeanStep].kind == ALU_UPDATE && !ctrl_q[MeanStep].first[f];

    always_comb begin
      step = '0;
      if (stepping) begin
        step = step_neg ? {2'b11, ~fine_step[FineStepW-1:FineW], fine_sum[FineW+1]}
            : {2'b00, fine_step[FineStepW-1:FineW], fine_sum[FineW+1]};
      end
    end

    always_ff @(posedge clk_i) begin
      step_q    <= step;
      handoff_q <= (ctrl_q[MeanStep-KT_SLOT].fwd == KT_FWD_W'(1)) ? step : '0;
    end

    // STAGE MeanAdd: mean' = base + whole part + carry
    logic [StepW-1:0] mean_sum;
    logic mean_sum_unused;  // carry out and the bit below the last place

    assign mean_sum = lookahead_sum({1'b0, base_q, 1'b1}, step_q, 1'b0);
    assign mean_sum_unused = ^{mean_sum[StepW-1], mean_sum[0]};

    always_ff @(posedge clk_i) begin
      if (at_phase[MeanAdd%KT_SLOT]) begin
        mean_new_q[0] <= mean_sum[MeanW:1];
        for (int j = 1; j < $size(mean_new_q); j++) begin
          mean_new_q[j] <= mean_new_q[j-1];
        end
      end
    end

    // STAGE Delta2: delta2 = x - mean', both signs. In the next stage its
    // sign, lead and mantissa for VarMul, and the exponent of p.
    logic [MeanW-1:0] scaled_delta2, mean_delta2;
    logic [LeadW-1:0] lead_mid;
    logic zero_mid;
    logic signed [OffW-1:0] k_d;
    delta_raw_t delta2;

    assign scaled_delta2 = {sample_q[slot_of(Delta2, 0)][f], FracW'(0)};
    assign mean_delta2 = mean_new_q[slot_of(Delta2, MeanAdd)];
    assign lead_mid = delta_q[slot_of(Delta2+1, MeanUse)].lead;
    assign zero_mid = delta_q[slot_of(Delta2+1, MeanUse)].zero;
    assign delta2 = scan_of(gap2_q, gap2_neg_q);
    assign delta2_man = man_of(delta2.magnitude, delta2.lead);
    assign k_d = OffW'(lead_mid) + OffW'(delta2.lead) - OffW'(1);

    always_ff @(posedge clk_i) begin
      if (at_phase[Delta2%KT_SLOT]) begin
        gap2_q     <= {1'b0, scaled_delta2} - {1'b0, mean_delta2};
        gap2_neg_q <= mean_delta2 - scaled_delta2;
      end
      if (at_phase[(Delta2+1)%KT_SLOT]) begin
        k_q      <= k_d;
        p_zero_q <= zero_mid || delta2.zero;
      end
    end

    // STAGE VarMul: delta * delta2 on the multiplier. Variance source for
    // fwd other than 1, with its offset u = max(e, 1) - k against p.
    kt_var_t var_pre;

    always_comb begin
      unique case (ctrl_q[VarMul].fwd)
        KT_FWD_W'(2): var_pre = var_new_q[slot_of(VarMul+2*KT_SLOT, VarAdd)];
        KT_FWD_W'(3): var_pre = var_new_q[slot_of(VarMul+3*KT_SLOT, VarAdd)];
        KT_FWD_W'(4): var_pre = var_new_q[slot_of(VarMul+4*KT_SLOT, VarAdd)];
        KT_FWD_W'(5): var_pre = var_new_q[slot_of(VarMul+5*KT_SLOT, VarAdd)];
        default:      var_pre = stats_var_q[slot_of(VarMul, 0)][f];
      endcase
    end

    always_ff @(posedge clk_i) begin
      var_pre_q <= var_pre;
      u_pre_q   <= $signed(OffW'(exp_floor(var_pre.exp))) - k_q;
    end

    // STAGE VarUse: p - var on the grid of the larger, and the result grid
    kt_var_t var_in;
    logic signed [OffW-1:0] u;
    logic p_short, align_var, keep_var_grid;
    logic [ManW-1:0] p_al, v_al, diff_neg;
    logic [ManW:0] diff_pos;
    logic [OffW:0] grid_test;  // its sign tells which grid
    logic [BiasW-1:0] exp0;
    logic signed [OffW-1:0] var_shift;
    logic [RShiftW-1:0] r_shift;

    localparam int unsigned VarNext = slot_of(VarUse + KT_SLOT, VarAdd);  // fwd = 1

    assign var_in = var_next_q ? var_new_q[VarNext] : var_pre_q;
    assign u = var_next_q ? u_new_q : u_pre_q;
    assign p_short = !product_q[ProdW-1];  // p has its lead one place below the bound
    assign r_shift = r_shift_q[slot_of(VarUse, RecipOut)];
    assign align_var = p_zero_q || !u[OffW-1];  // difference grid from var

    assign p_al = p_zero_q ? '0 : (product_q[ProdW-1-:ManW] >> (align_var ? u : '0));
    // Shifted by -u as one place and then ~u, to keep a negation off the path
    assign v_al = align_var ? var_in.man[VManW-1-:ManW] : (var_in.man[VManW-1-:ManW] >> 1) >> ~u;
    assign diff_pos = (ManW + 1)'(lookahead_sum(StepW'({1'b0, p_al}), StepW'(~{1'b0, v_al}), 1'b1));
    assign diff_neg = ManW'(lookahead_sum(StepW'(v_al), StepW'(~p_al), 1'b1));
    assign diff_abs = diff_pos[ManW] ? diff_neg : diff_pos[ManW-1:0];

    // T = A + 1 unless r * p sets a higher grid
    assign grid_test = {u[OffW-1], u} + (OffW + 1)'(r_shift) + (OffW + 1)'(p_short) - (OffW + 1)'(1);
    assign keep_var_grid = p_zero_q || !grid_test[OffW];

    always_comb begin
      if (keep_var_grid) begin
        exp0       = BiasW'(exp_floor(var_in.exp)) + BiasW'(1);
        var_shift  = OffW'(7);
        diff_shift = RShiftW'(4) + r_shift + (align_var ? '0 : RShiftW'(u));
      end else begin
        exp0       = BiasW'(k_q + OffW'(2) - OffW'(r_shift) - OffW'(p_short));
        var_shift  = u + OffW'(p_short) + OffW'(r_shift) + OffW'(6);
        diff_shift = RShiftW'(5) - RShiftW'(p_short);
      end
    end

    always_ff @(posedge clk_i) begin
      var_shift_q <= var_shift;
      if (at_phase[VarUse%KT_SLOT]) begin
        diff_neg_q   <= diff_pos[ManW];
        diff_shift_q <= diff_shift;
        exp0_q       <= exp0;
        var_prior_q  <= var_in;
      end
    end

    // STAGE DiffMul: (p - var) * r on the multiplier, var onto the result grid
    // with the dither, exponent and offset candidates for the next op
    logic [GridW-1:0] var_grid;
    logic signed [OffW-1:0] k_next;

    assign k_next = k_d;  // the op now at DiffMul - KT_SLOT, whose k forms this cycle
    assign var_grid = (var_shift_q < 0) ? GridW'(var_prior_q.man >> -var_shift_q)
        : GridW'({var_prior_q.man, 7'b0} >> (OffW'(7) - var_shift_q));

    // The product of this op leaves the multiplier in this stage, and its
    // shift onto the result grid is registered to keep it out of VarAdd.
    always_ff @(posedge clk_i) begin
      var_grid_q <= GridW'(lookahead_sum(
          StepW'(var_grid), StepW'(var_dither_q[slot_of(DiffMul, 0)][f]), 1'b0
      ));
      diff_grid_q <= diff_neg_q ? ~GridW'(product >> diff_shift_q) : GridW'(product >> diff_shift_q);
      for (int s = 0; s < 4; s++) begin
        logic [BiasW-1:0] exp_s;
        exp_s = exp0_q - BiasW'(s);
        u_cand_q[s]   <= $signed(OffW'(exp_s)) - k_next;
        exp_cand_q[s] <= exp_s;
        floor_q[s]    <= BiasW'(s) >= exp0_q;
      end
      floor_shift_q <= 2'(exp0_q - BiasW'(1));
      u_zero_q <= OffW'(1) - k_next;
      u_pass_q <= $signed(OffW'(exp_floor(var_prior_q.exp))) - k_next;
    end

    // STAGE VarAdd: (p - var) * r onto the result grid, var' = var + (p - var) * r,
    // rounded and normalized. The sum is a carry-select sum, and both
    // candidates for its upper part are normalized before the carry out of
    // the lower part picks one.
    logic [SumW-1:0] var_addend, var_sum;
    logic [SplitW:0] var_low;  // with the carry out
    logic [SumW-1:0] var_sum_by[2];
    logic [VManW-1:0] grid_man_by[2], norm_man_by[2];
    logic [1:0] lead_shift_by[2], norm_shift_by[2];
    logic [BiasW-1:0] exp_out_by[2];
    logic signed [OffW-1:0] u_norm_by[2];
    logic [VManW-1:0] grid_man, norm_man;
    logic [1:0] norm_shift;
    logic [BiasW-1:0] exp_out;
    logic var_carry;
    kt_var_t var_next;
    logic signed [OffW-1:0] u_next;
    logic [Guard-1:0] var_sum_unused;  // below the result grid

    assign var_addend = {{2{diff_neg_q}}, diff_grid_q};
    assign var_low = (SplitW + 1)'(lookahead_sum(
        StepW'(var_grid_q[SplitW-1:0]), StepW'(var_addend[SplitW-1:0]), diff_neg_q
    ));
    assign var_carry = var_low[SplitW];

    for (genvar c = 0; c < 2; c++) begin : g_var_carry
      assign var_sum_by[c] = {
        (SumW - SplitW)'(lookahead_sum(
            StepW'({2'b0, var_grid_q[GridW-1:SplitW]}), StepW'(var_addend[SumW-1:SplitW]), 1'(c)
        )),
        var_low[SplitW-1:0]
      };
      assign grid_man_by[c] = var_sum_by[c][GridW-1:Guard];

      // Shift by up to three places, fewer near the bottom of the range
      always_comb begin
        if (grid_man_by[c][VManW-1]) lead_shift_by[c] = 2'd0;
        else if (grid_man_by[c][VManW-2]) lead_shift_by[c] = 2'd1;
        else if (grid_man_by[c][VManW-3]) lead_shift_by[c] = 2'd2;
        else lead_shift_by[c] = 2'd3;
        norm_shift_by[c] = floor_q[lead_shift_by[c]] ? floor_shift_q : lead_shift_by[c];
        norm_man_by[c]   = grid_man_by[c] << norm_shift_by[c];
        exp_out_by[c]    = exp_cand_q[norm_shift_by[c]];
        u_norm_by[c]     = norm_man_by[c][VManW-1] ? u_cand_q[norm_shift_by[c]] : u_zero_q;
      end
    end

    assign var_sum = var_sum_by[var_carry];
    assign grid_man = grid_man_by[var_carry];
    assign norm_man = norm_man_by[var_carry];
    assign norm_shift = norm_shift_by[var_carry];
    assign exp_out = exp_out_by[var_carry];
    assign var_sum_unused = var_sum[Guard-1:0];

    always_comb begin
      var_next = '{exp: ExpW'(exp_out), man: norm_man};
      u_next   = u_norm_by[var_carry];
      if (!norm_man[VManW-1]) begin
        var_next.exp = '0;
      end

      if (ctrl_q[VarAdd].kind == ALU_PASS) begin
        var_next = var_prior_q;
        u_next   = u_pass_q;
      end else if (ctrl_q[VarAdd].kind == ALU_INIT || ctrl_q[VarAdd].first[f]) begin
        var_next = '0;
        u_next   = u_zero_q;
      end
    end

    always_ff @(posedge clk_i) begin
      u_new_q <= u_next;
      if (at_phase[VarAdd%KT_SLOT]) begin
        var_new_q[0] <= var_next;
        for (int j = 1; j < $size(var_new_q); j++) begin
          var_new_q[j] <= var_new_q[j-1];
        end
      end
    end

    `KT_ASSERT(step_shift_in_range, ctrl_q[MeanStep].valid |-> !fine_shift_q[OffW-1])

`ifndef SYNTHESIS
    // The carry-select delta against the plain sums
    logic [StepW-2:0] plain_up;
    logic [ MagW-1:0] plain_down;
    assign plain_up   = (StepW - 1)'(({gap_q, 1'b1} + ~handoff_q) >> 1);
    assign plain_down = MagW'(({gap_neg_q, 1'b1} + handoff_q) >> 1);
    `KT_ASSERT(delta_use_exact,
               ctrl_q[MeanUse].valid |-> delta_use == delta_of(plain_up, plain_down))
`endif

    // delta2 is zero or has the sign of delta, so p is never negative
    `KT_ASSERT(delta2_sign,
               ctrl_q[VarMul].valid && ctrl_q[VarMul].kind == ALU_UPDATE |->
               delta2.zero || delta_var.zero || delta2.neg == delta_var.neg)

    assign var_sum_neg[f] = var_sum[SumW-1];
    assign var_sum_high[f] = var_sum[GridW];
    assign var_exp_high[f] = norm_man[VManW-1] && exp_out > BiasW'(ExpMax);
    assign var_norm_short[f] = grid_man != '0 && grid_man[VManW-1-:4] == '0 && exp0_q > BiasW'(3);
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  always_comb begin
    res_o.valid          = ctrl_q[Last].valid;
    res_o.stats.len_mean = mean_out[0];
    res_o.stats.len_var  = var_out[0];
    res_o.stats.iat_mean = mean_out[1];
    res_o.stats.iat_var  = var_out[1];
    res_o.prior.len_mean = mean_prior_out[0];
    res_o.prior.len_var  = var_prior_out[0];
    res_o.prior.iat_mean = mean_prior_out[1];
    res_o.prior.iat_var  = var_prior_out[1];
    res_o.len_mean_code  = mean_out[0][MeanW-1-:KT_SAMPLE_W];
    res_o.len_var_code   = {var_out[0].exp, var_out[0].man[VManW-2-:(KT_SAMPLE_W-ExpW)]};
    res_o.iat_mean_code  = mean_out[1][MeanW-1-:KT_SAMPLE_W];
    res_o.iat_var_code   = {var_out[1].exp, var_out[1].man[VManW-2-:(KT_SAMPLE_W-ExpW)]};
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Issue history for the checks below, kept apart from the pipeline
  localparam int unsigned Seen = KT_SLOT * KT_FWD_MAX;
  logic [Seen:1] issued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[Seen-1:1], op_i.valid};
    end
  end

  `KT_ASSERT(latency, op_i.valid |-> ##(KT_ALU_LAT) res_o.valid)
  `KT_ASSERT(no_stray_result, res_o.valid |-> issued_q[KT_ALU_LAT])
  for (genvar d = 1; d <= KT_FWD_MAX; d++) begin : g_fwd_check
    `KT_ASSERT(fwd_source_valid, op_i.valid && op_i.fwd == KT_FWD_W'(d) |-> issued_q[KT_SLOT*d])
  end
`endif
  `KT_ASSERT(one_op_per_slot, op_i.valid |-> !ctrl_q[1].valid && !ctrl_q[2].valid)
  `KT_ASSERT(op_on_phase, op_i.valid && seen_q |-> slot_q == 2'd0)
  `KT_ASSERT(fwd_range, op_i.valid |-> op_i.fwd <= KT_FWD_W'(KT_FWD_MAX))
  `KT_ASSERT(one_product_per_cycle, $onehot0({ctrl_q[MeanMul].valid, ctrl_q[VarMul].valid,
                                              ctrl_q[DiffMul].valid}))
  `KT_ASSERT_KNOWN(res_valid_known, res_o.valid)
  for (genvar d = 0; d <= KT_FWD_MAX; d++) begin : g_cover_fwd
    `KT_COVER(fwd, op_i.valid && op_i.fwd == KT_FWD_W'(d))
  end
  `KT_ASSERT(res_known, res_o.valid |-> !$isunknown(res_o))

  for (genvar f = 0; f < Features; f++) begin : g_check
    logic update;
    assign update = ctrl_q[VarAdd].valid && ctrl_q[VarAdd].kind == ALU_UPDATE
        && !ctrl_q[VarAdd].first[f];
    `KT_ASSERT(r_below_one, ctrl_q[RecipOut].valid |-> recip_shift[f] >= RShiftW'(1))
    `KT_ASSERT(var_not_negative, update |-> !var_sum_neg[f])
    `KT_ASSERT(var_in_grid, update |-> !var_sum_high[f])
    `KT_ASSERT(var_norm_in_reach, update |-> !var_norm_short[f])
    `KT_ASSERT(var_exp_in_range, update |-> !var_exp_high[f])
    `KT_ASSERT(var_normalized, res_o.valid |-> (var_out[f].exp != '0) == var_out[f].man[VManW-1])

    // Normalization shifts and results below 2^-31
    for (genvar n = 0; n < 4; n++) begin : g_cover_shift
      `KT_COVER(norm_shift, update && g_feature[f].norm_shift == 2'(n))
    end
    `KT_COVER(denormal, update && g_feature[f].grid_man != '0 && !g_feature[f].norm_man[VManW-1])
  end

endmodule
