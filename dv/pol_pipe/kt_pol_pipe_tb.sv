// Policer pipeline testbench top with flat ports for the C++ harness.
`include "kt_assert.svh"

module kt_pol_pipe_tb
  import kt_pkg::*;
  import kt_pol_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic [63:0] time_ns_i,

  // Op at issue
  input  logic                op_valid_i,
  output logic                op_ready_o,
  input  logic [KT_VRD_W-1:0] op_vrd_i,
  input  logic                op_keyed_i,
  input  logic [KP_SET_W-1:0] op_set0_i,
  input  logic [KP_SET_W-1:0] op_set1_i,
  input  logic [KP_TAG_W-1:0] op_tag_i,
  input  logic [KP_LEN_W-1:0] op_len_i,
  input  logic                op_len_sat_i,
  input  logic [KP_TAT_W-1:0] op_now_i,
  input  logic                op_red_drop_i,
  input  logic                op_b_pacer_i,
  input  logic                op_a_en_i,
  input  logic [KP_INC_W-1:0] op_a_inc_i,
  input  logic [KP_TOL_W-1:0] op_a_tol_i,
  input  logic                op_b_en_i,
  input  logic [KP_INC_W-1:0] op_b_inc_i,
  input  logic [KP_TOL_W-1:0] op_b_tol_i,
  input  logic                held_valid_i,
  input  logic [KP_TAT_W-1:0] held_now_i,
  input  logic                oldest_valid_i,
  input  logic [KP_TAT_W-1:0] oldest_now_i,
  input  logic                join_empty_i,
  input  logic [KP_TOL_W-1:0] max_tol_i,
  output logic                hold_first_o,
  output logic                hold_rate_o,

  // Output queue
  input  logic                     out_credit_i,
  output logic                     out_reserve_o,
  output logic                     out_push_o,
  output logic [     KT_VRD_W-1:0] pvd_vrd_o,
  output logic [              1:0] pvd_colour_o,
  output logic                     pvd_drop_o,
  output logic [              1:0] pvd_cause_o,
  output logic                     pvd_a_applied_o,
  output logic                     pvd_b_applied_o,
  output logic                     pvd_pacer_o,
  output logic                     pvd_shared_o,
  output logic                     pvd_not_keyed_o,
  output logic                     pvd_len_sat_o,
  output logic [   KP_DELAY_W-1:0] pvd_delay_o,
  output logic [     KP_LEN_W-1:0] pvd_len_o,
  output logic [KP_PVD_RSVD_W-1:0] pvd_rsvd_o,

  // Status
  output logic       init_done_o,
  output logic       step_busy_o,
  output logic       tbl_wr_o,
  output logic [1:0] evt_scrub_inv_o,
  output logic       evt_time_step_o,
  output logic       evt_drop_red_o,
  output logic       evt_drop_pace_o,
  output logic       evt_shared_o,
  output logic       evt_unmetered_o,
  output logic       evt_not_keyed_o,
  output logic       evt_len_sat_o,
  output logic       evt_other_o,

  // Scrubber position and a scrub visit right behind a write of its way
  output logic [ KP_SUB_W-1:0] scrub_sub_o,
  output logic [ KP_SET_W-1:0] scrub_set_o,
  output logic [ KP_WAY_W-1:0] scrub_way_o,
  output logic                 scrub_behind_write_o,
  output logic [ KP_SUB_W-1:0] scrub_behind_write_sub_o,

  // Lookup of a keyed packet at c3: a hit, and the sub-table it used
  output logic look_o,
  output logic look_hit_o,
  output logic look_sub_o,
  output logic look_shared_o
);

  kp_op_t                     op;
  kp_pvd_t                    pvd;
  kp_evt_t                    evt;
  logic [KP_SUBS-1:0] tbl_rd;
  logic [KP_SUBS-1:0][KP_SET_W-1:0] tbl_rd_sets;
  kp_entry_t [KP_SUBS-1:0][KP_WAYS-1:0] tbl_rd_entries;
  logic        [KP_SET_W-1:0] tbl_wr_set;
  logic [KP_SUBS-1:0][KP_WAYS-1:0] tbl_wr_ways;
  kp_entry_t   [ KP_WAYS-1:0] tbl_wr_entries;
  kt_verdict_t                vrd;

  // ---------------------------------------------------------------------------
  // OP
  // ---------------------------------------------------------------------------
  assign vrd = kt_verdict_t'(op_vrd_i);

  always_comb begin
    op              = '0;
    op.vrd          = op_vrd_i;
    op.rec.keyed    = op_keyed_i;
    op.rec.set[0]   = op_set0_i;
    op.rec.set[1]   = op_set1_i;
    op.rec.tag      = op_tag_i;
    op.rec.len      = op_len_i;
    op.rec.len_sat  = op_len_sat_i;
    op.rec.now      = op_now_i;
    op.cls.red_drop = op_red_drop_i;
    op.cls.b_pacer  = op_b_pacer_i;
    op.cls.a_en     = op_a_en_i;
    op.cls.b_en     = op_b_en_i;
    op.cls.a_prof   = vrd.cls;
    op.cls.b_prof   = ~vrd.cls;
    op.a.en         = op_a_en_i;
    op.a.inc        = op_a_inc_i;
    op.a.tol        = op_a_tol_i;
    op.b.en         = op_b_en_i;
    op.b.inc        = op_b_inc_i;
    op.b.tol        = op_b_tol_i;
  end

  // ---------------------------------------------------------------------------
  // PIPE AND TABLE
  // ---------------------------------------------------------------------------
  kt_pol_pipe u_pipe (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .time_ns_i     (time_ns_i),
    .op_valid_i    (op_valid_i),
    .op_i          (op),
    .op_ready_o    (op_ready_o),
    .held_valid_i  (held_valid_i),
    .held_now_i    (held_now_i),
    .oldest_valid_i(oldest_valid_i),
    .oldest_now_i  (oldest_now_i),
    .join_empty_i  (join_empty_i),
    .max_tol_i     (max_tol_i),
    .hold_first_o  (hold_first_o),
    .hold_rate_o   (hold_rate_o),
    .tbl_rd_o      (tbl_rd),
    .tbl_rd_sets_o (tbl_rd_sets),
    .tbl_entries_i (tbl_rd_entries),
    .tbl_wr_o      (tbl_wr_o),
    .tbl_wr_set_o  (tbl_wr_set),
    .tbl_wr_ways_o (tbl_wr_ways),
    .tbl_entries_o (tbl_wr_entries),
    .out_credit_i  (out_credit_i),
    .out_reserve_o (out_reserve_o),
    .out_push_o    (out_push_o),
    .out_pvd_o     (pvd),
    .init_done_o   (init_done_o),
    .step_busy_o   (step_busy_o),
    .evt_o         (evt)
  );

  kt_pol_table u_table (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rd_i        (tbl_rd),
    .rd_sets_i   (tbl_rd_sets),
    .rd_entries_o(tbl_rd_entries),
    .wr_i        (tbl_wr_o),
    .wr_set_i    (tbl_wr_set),
    .wr_ways_i   (tbl_wr_ways),
    .wr_entries_i(tbl_wr_entries)
  );

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  assign pvd_vrd_o = pvd.vrd;
  assign pvd_colour_o = pvd.result.colour;
  assign pvd_drop_o = pvd.result.drop;
  assign pvd_cause_o = pvd.result.cause;
  assign pvd_a_applied_o = pvd.result.a_applied;
  assign pvd_b_applied_o = pvd.result.b_applied;
  assign pvd_pacer_o = pvd.result.pacer;
  assign pvd_shared_o = pvd.shared;
  assign pvd_not_keyed_o = pvd.not_keyed;
  assign pvd_len_sat_o = pvd.len_sat;
  assign pvd_delay_o = pvd.delay;
  assign pvd_len_o = pvd.len;
  assign pvd_rsvd_o = pvd.rsvd;

  assign evt_scrub_inv_o = evt.scrub_inv;
  assign evt_time_step_o = evt.time_step;
  assign evt_drop_red_o = evt.drop_red;
  assign evt_drop_pace_o = evt.drop_pace;
  assign evt_shared_o = evt.shared;
  assign evt_unmetered_o = evt.unmetered;
  assign evt_not_keyed_o = evt.not_keyed;
  assign evt_len_sat_o = evt.len_sat;
  // fields that belong to other units must stay zero
  assign evt_other_o     = evt.pvd_out || evt.colour != KP_GREEN || evt.len != '0
                           || evt.in_stall;

  // ---------------------------------------------------------------------------
  // PROBES
  // ---------------------------------------------------------------------------
  assign scrub_sub_o = u_pipe.visit_sub_q;
  assign scrub_set_o = u_pipe.visit_set_q;
  assign scrub_way_o = u_pipe.visit_way_q;
  assign scrub_behind_write_o = u_pipe.look_en && u_pipe.op0_q.kind == u_pipe.KIND_SCRUB
                                && u_pipe.op1_q.kind == u_pipe.KIND_PKT && u_pipe.op1_q.wr_way
                                && u_pipe.op1_q.sub == u_pipe.op0_q.sub
                                && u_pipe.op1_q.set[u_pipe.op0_q.sub]
                                   == u_pipe.op0_q.set[u_pipe.op0_q.sub]
                                && u_pipe.op1_q.way == u_pipe.op0_q.way;
  assign scrub_behind_write_sub_o = u_pipe.op0_q.sub;
  assign look_o = u_pipe.look_en && u_pipe.look_pkt && u_pipe.op0_q.keyed;
  assign look_hit_o = u_pipe.any_hit;
  assign look_sub_o = u_pipe.look_sub;
  assign look_shared_o = u_pipe.use_pair;

endmodule
