// Concurrent forms of the ACL lookup proofs, bound into the formal harness.
`include "kt_assert.svh"

module kt_acl_sva
  import kt_pkg::*;
  import kt_acl_pkg::*;
#(
  parameter  int unsigned Levels    = 2,
  parameter  int unsigned Nodes     = 8,
  parameter  int unsigned Slots     = 8,
  localparam int unsigned NodeAddrW = $clog2(Nodes),
  localparam int unsigned SlotW     = $clog2(Slots),
  localparam int unsigned Reads     = KA_LEAF_SLOTS
) (
  input logic clk_i,
  input logic rst_ni,

  // Issue and the combinational walk of that cycle
  input logic                                 issue_i,
  input ka_avd_t                              issue_avd_i,
  input logic     [ Levels:1]                 walk0_read_i,
  input logic     [ Levels:1][NodeAddrW-1:0]  walk0_addr_i,
  input ka_node_t [ Levels:1]                 walk0_node_i,
  input logic     [ Levels:1]                 walk1_read_i,
  input logic     [ Levels:1][NodeAddrW-1:0]  walk1_addr_i,
  input ka_node_t [ Levels:1]                 walk1_node_i,
  input logic     [Reads-1:0]                 rule_read_i,
  input logic     [Reads-1:0][    SlotW-1:0]  rule_slot_i,
  input ka_rule_t [Reads-1:0]                 rule_row_i,

  // Memory ports
  input logic     [Levels:1]                node_read_i,
  input logic     [Levels:1][NodeAddrW-1:0] node_addr_i,
  input ka_node_t [Levels:1]                node_rdata_i,
  input logic                               rules_read_i,
  input logic     [   SlotW-1:0]            rules_addr_i,
  input ka_rule_t                           rules_rdata_i,
  input logic                               rows_written_i,

  // Rows and commits
  input logic node_accept_i,
  input logic node_done_i,
  input logic rule_accept_i,
  input logic rule_done_i,
  input logic commit_done_i,
  input logic old_live_i,
  input logic old_in_flight_i,

  // Verdicts
  input logic    push_i,
  input ka_avd_t avd_i,
  input logic    m_avd_tvalid_i,
  input ka_avd_t m_avd_tdata_i,
  input logic    expect_valid_i,
  input ka_avd_t expect_avd_i
);

  localparam int unsigned RuleRead = KA_LEVEL_CYCLES * Levels + 3;
  localparam int unsigned PushCycle = RuleRead + 6;

  // verilog_format: off

  // ---------------------------------------------------------------------------
  // PROPERTY A: THE COMBINATIONAL WALK
  // ---------------------------------------------------------------------------
  property p_verdict;
    ka_avd_t expected;
    (issue_i, expected = issue_avd_i) |-> ##PushCycle (push_i && avd_i == expected);
  endproperty

  `KT_ASSERT(verdict_walk, p_verdict)

  // ---------------------------------------------------------------------------
  // PROPERTY B: EVERY READ OF A LOOKUP IN ITS OWN GENERATION
  // ---------------------------------------------------------------------------
  // T0 reads level L in cycle 2L after issue and T1 one cycle later. Each read
  // is at the walk's address and returns the row that the walk used at issue.
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned T0Read = 2 * level;
    localparam int unsigned T1Read = 2 * level + 1;

    property p_t0_read;
      logic [NodeAddrW-1:0] expected_addr;
      ka_node_t expected_node;
      (issue_i && walk0_read_i[level], expected_addr = walk0_addr_i[level],
       expected_node = walk0_node_i[level])
      |-> ##T0Read (node_read_i[level] && node_addr_i[level] == expected_addr)
          ##1 node_rdata_i[level] == expected_node;
    endproperty

    property p_t1_read;
      logic [NodeAddrW-1:0] expected_addr;
      ka_node_t expected_node;
      (issue_i && walk1_read_i[level], expected_addr = walk1_addr_i[level],
       expected_node = walk1_node_i[level])
      |-> ##T1Read (node_read_i[level] && node_addr_i[level] == expected_addr)
          ##1 node_rdata_i[level] == expected_node;
    endproperty

    `KT_ASSERT(t0_read, p_t0_read)
    `KT_ASSERT(t1_read, p_t1_read)
    `KT_ASSERT(t0_no_read, issue_i && !walk0_read_i[level] |-> ##T0Read !node_read_i[level])
    `KT_ASSERT(t1_no_read, issue_i && !walk1_read_i[level] |-> ##T1Read !node_read_i[level])
    `KT_ASSERT(read_for_lookup,
               node_read_i[level] |-> $past(issue_i, T0Read) || $past(issue_i, T1Read))
  end

  for (genvar k = 0; k < Reads; k++) begin : g_rule
    localparam int unsigned Read = RuleRead + k;

    property p_rule_read;
      logic [SlotW-1:0] expected_slot;
      ka_rule_t expected_row;
      (issue_i && rule_read_i[k], expected_slot = rule_slot_i[k], expected_row = rule_row_i[k])
      |-> ##Read (rules_read_i && rules_addr_i == expected_slot)
          ##1 rules_rdata_i == expected_row;
    endproperty

    `KT_ASSERT(rule_read, p_rule_read)
    `KT_ASSERT(rule_no_read, issue_i && !rule_read_i[k] |-> ##Read !rules_read_i)
  end

  `KT_ASSERT(rule_read_for_lookup, rules_read_i |-> $past(issue_i, RuleRead) ||
             $past(issue_i, RuleRead + 1) || $past(issue_i, RuleRead + 2))
  `KT_ASSERT(rows_written, rows_written_i)

  // ---------------------------------------------------------------------------
  // PROPERTY C: ROWS LAND BEFORE THE NEW GENERATION READS
  // ---------------------------------------------------------------------------
  // A lookup of the new generation issues at the commit or later and reads two
  // cycles after its issue at the earliest, so an accepted row that is written
  // before any commit is in memory for every such read.
  `KT_ASSERT(old_live_exact, old_live_i == old_in_flight_i)
  `KT_ASSERT(node_before_commit, node_accept_i |-> !commit_done_i until node_done_i)
  `KT_ASSERT(rule_before_commit, rule_accept_i |-> !commit_done_i until rule_done_i)

  // ---------------------------------------------------------------------------
  // PROPERTY D: ISSUE ORDER
  // ---------------------------------------------------------------------------
  `KT_ASSERT(push_for_issue, push_i |-> $past(issue_i, PushCycle))
  `KT_ASSERT(avd_in_order, m_avd_tvalid_i |-> expect_valid_i && m_avd_tdata_i == expect_avd_i)
  `KT_ASSERT(avd_owed, expect_valid_i |-> m_avd_tvalid_i)

  // verilog_format: on

endmodule

bind kt_acl_formal kt_acl_sva #(
  .Levels(Levels),
  .Nodes (Nodes),
  .Slots (Slots)
) u_sva (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .issue_i       (issue),
  .issue_avd_i   (issued.avd),
  .walk0_read_i  (issued.walk0.read),
  .walk0_addr_i  (issued.walk0.addr),
  .walk0_node_i  (issued_node0),
  .walk1_read_i  (issued.walk1.read),
  .walk1_addr_i  (issued.walk1.addr),
  .walk1_node_i  (issued_node1),
  .rule_read_i   (issued.rules.read),
  .rule_slot_i   (issued.rules.slot),
  .rule_row_i    (issued_rule),
  .node_read_i   (node_read),
  .node_addr_i   (node_read_addr),
  .node_rdata_i  (node_rdata),
  .rules_read_i  (rule_read),
  .rules_addr_i  (rule_read_addr),
  .rules_rdata_i (u_match.rule_rdata),
  .rows_written_i(&node_write_ok && node_wr_done == |node_write && rule_write_ok &&
                  rule_wr_done == rule_write),
  .node_accept_i (node_accept),
  .node_done_i   (node_wr_done),
  .rule_accept_i (rule_accept),
  .rule_done_i   (rule_wr_done),
  .commit_done_i (commit_done),
  .old_live_i    (old_live),
  .old_in_flight_i(old_in_flight),
  .push_i        (push),
  .avd_i         (avd),
  .m_avd_tvalid_i(m_avd_tvalid),
  .m_avd_tdata_i (m_avd_tdata),
  .expect_valid_i(expect_n_q != '0),
  .expect_avd_i  (expect_q[0])
);
