// Verdict acceptance, class-map and profile snapshot, and the L x T increments of both meters.
`include "kt_assert.svh"

module kt_pol_rate
  import kt_pkg::*;
  import kt_pol_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Verdicts from kt_top
  input  logic [KT_VRD_W-1:0] s_vrd_tdata_i,
  input  logic                s_vrd_tvalid_i,
  output logic                s_vrd_tready_o,

  // Head record of the join
  input  logic    rec_valid_i,
  input  kp_rec_t rec_i,
  output logic    rec_pop_o,

  // Configuration and control
  input kp_class_map_t   class_map_i,
  input kp_profile_set_t profiles_i,
  input logic            hold_i,
  input logic            init_done_i,

  // Ops to the pipe
  output logic                  op_valid_o,
  output kp_op_t                op_o,
  input  logic                  op_ready_i,
  output logic                  held_valid_o,
  output logic   [KP_TAT_W-1:0] held_now_o,

  output kp_evt_t evt_o
);

  // ---------------------------------------------------------------------------
  // TYPES AND WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned ProdW = KP_LEN_W + KP_MAN_W + 1;  // L * MAN plus the rounding row
  localparam int unsigned ShiftW = ProdW + (1 << KP_EXP_W) - 1;  // L * MAN * 2^EXP
  localparam int unsigned RoundLsb = KP_T_FRAC - KP_FRAC_W - 1;  // weight of one half unit
  localparam int unsigned IncFullW = ShiftW - RoundLsb - 1;
  localparam logic [KP_EXP_W-1:0] RoundExp = KP_EXP_W'(RoundLsb);  // largest EXP that rounds

  // One op passes through three phases after acceptance, the last one waiting
  // for the issue register when it is full.
  typedef enum logic [1:0] {
    PhaseMulA = 2'd0,
    PhaseMulB = 2'd1,
    PhaseLast = 2'd2
  } phase_e;

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  kt_verdict_t                vrd;  // only the class is read
  /* verilator lint_on UNUSEDSIGNAL */
  kp_class_t                  entry;
  kp_profile_t                prof_a;
  kp_profile_t                prof_b;
  logic                       room;
  logic                       accept;
  logic                       move;

  logic                       snap_valid_q;
  phase_e                     phase_q;
  kp_op_t                     snap_q;
  logic        [KP_MAN_W-1:0] snap_man_b_q;
  logic        [KP_EXP_W-1:0] snap_exp_b_q;

  logic                       mul_en;
  logic        [KP_MAN_W-1:0] mul_man_q;
  logic        [KP_LEN_W-1:0] mul_len_q;
  logic        [  RoundLsb:0] mul_round_q;
  logic        [   ProdW-1:0] mul_product;
  logic        [   ProdW-1:0] prod_q;

  logic        [KP_EXP_W-1:0] shift_exp_q;
  logic        [IncFullW-1:0] inc_full;
  logic        [KP_INC_W-1:0] inc;
  logic        [KP_INC_W-1:0] inc_a_q;

  logic                       op_valid_q;
  kp_op_t                     op_q;

  // ---------------------------------------------------------------------------
  // ACCEPTANCE AND SNAPSHOT
  // ---------------------------------------------------------------------------
  // Room depends on registers only. The snapshot register is free, or its op
  // leaves for an empty issue register at this edge.
  assign room = !snap_valid_q || ((phase_q == PhaseLast) && !op_valid_q);
  assign s_vrd_tready_o = rec_valid_i && room && !hold_i;
  assign accept = s_vrd_tvalid_i && s_vrd_tready_o;
  assign rec_pop_o = accept;

  assign vrd = kt_verdict_t'(s_vrd_tdata_i);
  assign entry = class_map_i[vrd.cls];
  assign prof_a = profiles_i[entry.a_prof];
  assign prof_b = profiles_i[entry.b_prof];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_valid_q <= 1'b0;
      phase_q      <= PhaseMulA;
    end else if (accept) begin
      snap_valid_q <= 1'b1;
      phase_q      <= PhaseMulA;
    end else if (move) begin
      snap_valid_q <= 1'b0;
    end else if (snap_valid_q && (phase_q != PhaseLast)) begin
      phase_q <= (phase_q == PhaseMulA) ? PhaseMulB : PhaseLast;
    end
  end

  // The class entry and both profiles are taken once, here, and travel with the op
  always_ff @(posedge clk_i) begin
    if (accept) begin
      snap_q       <= '0;
      snap_q.vrd   <= s_vrd_tdata_i;
      snap_q.rec   <= rec_i;
      snap_q.cls   <= entry;
      snap_q.a.en  <= entry.a_en;
      snap_q.a.tol <= prof_a.tol;
      snap_q.b.en  <= entry.b_en;
      snap_q.b.tol <= prof_b.tol;
      snap_man_b_q <= prof_b.man;
      snap_exp_b_q <= prof_b.exp;
    end
  end

  // ---------------------------------------------------------------------------
  // L x T
  // ---------------------------------------------------------------------------
  // MULTIPLY: meter A in the first phase, B in the second
  // The rounding half unit, 2^17 after the shift by EXP, enters the product
  // as one more row of weight 2^(17 - EXP), decoded into its own register.
  // Added after the shift, it would put a 40-bit carry chain behind the
  // shifter, which does not fit the cycle. From EXP 18 up the shifted product
  // has no bits below the half unit, so the row is zero.
  function automatic logic [RoundLsb:0] round_row(input logic [KP_EXP_W-1:0] exp);
    return (exp <= RoundExp) ? (RoundLsb + 1)'(1) << (RoundExp - exp) : '0;
  endfunction

  // Operands are registered a cycle ahead, so no phase select lies in front
  // of the multiplier or the shifter.
  always_ff @(posedge clk_i) begin
    if (accept) begin
      mul_len_q   <= rec_i.len;
      mul_man_q   <= prof_a.man;
      mul_round_q <= round_row(prof_a.exp);
      shift_exp_q <= prof_a.exp;
    end else if (snap_valid_q && (phase_q == PhaseMulA)) begin
      mul_man_q   <= snap_man_b_q;
      mul_round_q <= round_row(snap_exp_b_q);
    end else if (snap_valid_q && (phase_q == PhaseMulB)) begin
      shift_exp_q <= snap_exp_b_q;
    end
  end

  // The rounding half unit rides as the multiplier's addend row, so no carry
  // chain follows the shift
  kt_mul #(
      .AWidth(KP_LEN_W + 1),
      .BWidth(KP_MAN_W)
  ) u_mul (
    .a_i      ({1'b0, mul_len_q}),
    .b_i      (mul_man_q),
    .addend_i (ProdW'(mul_round_q)),
    .product_o(mul_product)
  );

  // The product register runs free. Its operands only change at acceptance
  // and after A, so it still holds B's product while the op waits at issue.
  always_ff @(posedge clk_i) begin
    prod_q <= mul_product;
  end

  assign mul_en = snap_valid_q && (phase_q != PhaseLast);

  // SHIFT: A in the second phase, B in the last
  // inc = (L * MAN * 2^EXP + 2^17) >> 18, with the 2^17 already in the product
  assign inc_full = IncFullW'((ShiftW'(prod_q) << shift_exp_q) >> (RoundLsb + 1));
  assign inc = inc_full[KP_INC_W-1:0];

  always_ff @(posedge clk_i) begin
    if (snap_valid_q && (phase_q == PhaseMulB)) begin
      inc_a_q <= inc;
    end
  end

  // ---------------------------------------------------------------------------
  // ISSUE REGISTER
  // ---------------------------------------------------------------------------
  assign move = snap_valid_q && (phase_q == PhaseLast) && (!op_valid_q || op_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else if (move) begin
      op_valid_q <= 1'b1;
    end else if (op_ready_i) begin
      op_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      op_q       <= snap_q;
      op_q.a.inc <= inc_a_q;
      op_q.b.inc <= inc;
    end
  end

  assign op_valid_o   = op_valid_q;
  assign op_o         = op_q;

  // The issue register holds the older op when both stages are full
  assign held_valid_o = snap_valid_q || op_valid_q;
  assign held_now_o   = op_valid_q ? op_q.rec.now : snap_q.rec.now;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    evt_o          = '0;
    evt_o.in_stall = init_done_i && s_vrd_tvalid_i && !s_vrd_tready_o;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(vrd_in_hold, s_vrd_tvalid_i && !s_vrd_tready_o |=> s_vrd_tvalid_i && $stable
                          (s_vrd_tdata_i))
  `KT_ASSERT(op_hold, op_valid_o && !op_ready_i |=> op_valid_o && $stable(op_o))
  `KT_ASSERT_ALWAYS(pop_needs_record, !rec_pop_o || rec_valid_i)
  `KT_ASSERT_ALWAYS(no_accept_in_hold, !s_vrd_tready_o || !hold_i)
  `KT_ASSERT_KNOWN(ready_known, {s_vrd_tready_o, op_valid_o, rec_pop_o})

  // One operand pair per cycle, each op's A and B in consecutive cycles
  `KT_ASSERT(mul_a_then_b, mul_en && (phase_q == PhaseMulA) |=> mul_en && (phase_q == PhaseMulB))
  `KT_ASSERT(mul_b_then_last, mul_en && (phase_q == PhaseMulB) |=> !mul_en)
  `KT_ASSERT(snapshot_kept, snap_valid_q && !move |=> $stable(snap_q) && $stable
                            ({snap_man_b_q, snap_exp_b_q}))

  // Committed profiles keep every increment below 2^39
  `KT_ASSERT_ALWAYS(inc_fits,
                    !snap_valid_q || (phase_q == PhaseMulA) || ((inc_full >> KP_INC_W) == '0))

  `KT_COVER(accept_at_move, accept && move)
  `KT_COVER(held_at_issue, snap_valid_q && (phase_q == PhaseLast) && op_valid_q && !op_ready_i)

endmodule
