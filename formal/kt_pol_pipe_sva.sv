// Concurrent forms of the policer pipe proofs, bound into the formal harness.
`include "kt_assert.svh"

module kt_pol_pipe_sva
  import kt_pkg::*;
  import kt_pol_pkg::*;
#(
  parameter int unsigned OutcomeW = 1
) (
  input logic clk_i,
  input logic rst_ni,

  // Slot grid and state
  input logic [1:0] phase_i,
  input logic       sweep_i,
  input logic       running_i,

  // Issue
  input logic                op_valid_i,
  input logic                credit_i,
  input logic                pkt_issue_i,
  input logic                scrub_issue_i,
  input logic [KT_VRD_W-1:0] issue_vrd_i,
  input logic                scrub_owed_i,

  // Results and their serial forms
  input logic                push_i,
  input kp_pvd_t             pvd_i,
  input kp_pvd_t             serial_pvd_i,
  input logic [OutcomeW-1:0] outcome_i,
  input logic [OutcomeW-1:0] unscrubbed_i,
  input logic                scrub_drop_i,
  input logic                drop_ok_i,
  input logic                ghosts_idle_i,

  // Table and shared pairs against the serial shadow
  input logic table_ok_i,
  input logic pairs_ok_i,
  input logic ram_dup_i
);

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // SERIAL METERING
  // ---------------------------------------------------------------------------
  `KT_ASSERT(result_serial, push_i |-> pvd_i == serial_pvd_i)
  `KT_ASSERT(table_serial, !sweep_i |-> table_ok_i)
  `KT_ASSERT(pairs_serial, !sweep_i |-> pairs_ok_i)

  // ---------------------------------------------------------------------------
  // ONE WAY PER FLOW
  // ---------------------------------------------------------------------------
  `KT_ASSERT(one_way, !sweep_i |-> !ram_dup_i)

  // ---------------------------------------------------------------------------
  // SCRUBBING IS INVISIBLE
  // ---------------------------------------------------------------------------
  `KT_ASSERT(unscrubbed_outcome, push_i |-> outcome_i == unscrubbed_i)
  `KT_ASSERT(scrub_limit, scrub_drop_i |-> drop_ok_i)
  `KT_ASSERT(scrubbed_idle, push_i |-> ghosts_idle_i)

  // ---------------------------------------------------------------------------
  // NOTHING LOST OR DUPLICATED
  // ---------------------------------------------------------------------------
  property p_result;
    logic [KT_VRD_W-1:0] vrd;
    (pkt_issue_i, vrd = issue_vrd_i) |-> ##5 (push_i && pvd_i.vrd == vrd);
  endproperty

  `KT_ASSERT(result_per_packet, p_result)
  `KT_ASSERT(result_only_for_packet, push_i |-> $past(pkt_issue_i, 5))
  `KT_ASSERT(issue_in_slot, pkt_issue_i || scrub_issue_i |-> phase_i == 2'd0 && !sweep_i)

  // ---------------------------------------------------------------------------
  // PROGRESS
  // ---------------------------------------------------------------------------
  // A waiting op with a credit loses at most the forced scrub slot, and the
  // scrubber's slot comes after 63 packet slots in a row.
  `KT_ASSERT(issue_bound,
             phase_i == 2'd0 && op_valid_i && credit_i && !sweep_i && !pkt_issue_i
             |-> scrub_issue_i ##3 (pkt_issue_i || !credit_i || sweep_i))
  `KT_ASSERT(scrub_forced, phase_i == 2'd0 && running_i && scrub_owed_i |-> scrub_issue_i)

  // verilog_format: on

endmodule

bind kt_pol_pipe_formal kt_pol_pipe_sva #(
  .OutcomeW($bits(outcome_t))
) u_sva (
  .clk_i        (clk_i),
  .rst_ni       (rst_ni),
  .phase_i      (phase_q),
  .sweep_i      (sweep),
  .running_i    (running),
  .op_valid_i   (op_valid_i),
  .credit_i     (out_credit_i),
  .pkt_issue_i  (pkt_issue),
  .scrub_issue_i(scrub_issue),
  .issue_vrd_i  (op_i.vrd),
  .scrub_owed_i (run_q == RunW'(KP_FORCE_SCRUB)),
  .push_i       (out_push),
  .pvd_i        (out_pvd),
  .serial_pvd_i (exp_pvd_q),
  .outcome_i    (out_outcome),
  .unscrubbed_i (ns_out_q),
  .scrub_drop_i (|way_drop || |pair_drop),
  .drop_ok_i    (drop_ok),
  .ghosts_idle_i(ghosts_idle),
  .table_ok_i   (&way_ok),
  .pairs_ok_i   (&pair_ok),
  .ram_dup_i    (ram_dup)
);
