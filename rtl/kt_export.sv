// Export queue in front of the m_exp stream.
`include "kt_assert.svh"

module kt_export
  import kt_pkg::*;
(
  input  logic                      clk_i,
  input  logic                      rst_ni,
  input  logic                      push_i,
  input  kt_export_t                data_i,
  output logic       [KT_EXP_W-1:0] m_exp_tdata_o,
  output logic                      m_exp_tvalid_o,
  input  logic                      m_exp_tready_i,
  output logic                      credit_o,
  output kt_evt_t                   evt_o
);

  localparam int unsigned LevelW = $clog2(KT_EXP_DEPTH + 1);

  logic                    full;
  logic                    pop;
  kt_export_t              head;
  logic       [LevelW-1:0] level;

  // QUEUE
  kt_fifo #(
      .Width(KT_EXP_W),
      .Depth(KT_EXP_DEPTH)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (data_i),
    .full_o (full),
    .pop_i  (pop),
    .valid_o(m_exp_tvalid_o),
    .data_o (head),
    .level_o(level)
  );

  assign pop           = m_exp_tvalid_o && m_exp_tready_i;
  assign m_exp_tdata_o = head;

  // CREDITS AND EVENTS
  assign credit_o      = pop;

  always_comb begin
    evt_o         = '0;
    evt_o.exp_out = pop;
  end

  // ASSERTIONS
  // Credits taken at issue bound the records in flight to the queue depth
  `KT_ASSERT_ALWAYS(no_push_when_full, !(push_i && full))
  `KT_ASSERT_ALWAYS(level_in_range, level <= LevelW'(KT_EXP_DEPTH))
  `KT_ASSERT(push_reason_set, push_i |-> (data_i.reason != EXP_NONE))
  `KT_ASSERT(push_reserved_zero, push_i |-> (data_i.rsvd == '0))
  `KT_ASSERT_KNOWN(valid_known, m_exp_tvalid_o)
  // Checked from the second edge in reset, because the flops are unknown until
  // a simulation without a reset edge meets its first clock
  `KT_ASSERT(valid_low_in_reset, !rst_ni && !$past(rst_ni) |-> !m_exp_tvalid_o, clk_i, 1'b1)
  `KT_COVER(held_when_full, full && !m_exp_tready_i)

endmodule
