// Verdict queue in front of the m_vrd stream.
`include "kt_assert.svh"

module kt_verdict
  import kt_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       push_i,
  input  kt_verdict_t                data_i,
  output logic        [KT_VRD_W-1:0] m_vrd_tdata_o,
  output logic                       m_vrd_tvalid_o,
  input  logic                       m_vrd_tready_i,
  output logic                       credit_o,
  output kt_evt_t                    evt_o
);

  localparam int unsigned LevelW = $clog2(KT_VRD_DEPTH + 1);

  logic                     full;
  logic                     pop;
  kt_verdict_t              head;
  logic        [LevelW-1:0] level;

  // QUEUE
  kt_fifo #(
      .Width(KT_VRD_W),
      .Depth(KT_VRD_DEPTH)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push_i),
    .data_i (data_i),
    .full_o (full),
    .pop_i  (pop),
    .valid_o(m_vrd_tvalid_o),
    .data_o (head),
    .level_o(level)
  );

  assign pop           = m_vrd_tvalid_o && m_vrd_tready_i;
  assign m_vrd_tdata_o = head;

  // CREDITS AND EVENTS
  assign credit_o      = pop;

  always_comb begin
    evt_o         = '0;
    evt_o.vrd_out = pop;
    evt_o.ent_low = pop && head.flags.ent_low;
  end

  // ASSERTIONS
  // Credits taken at issue bound the records in flight to the queue depth
  `KT_ASSERT_ALWAYS(no_push_when_full, !(push_i && full))
  `KT_ASSERT_ALWAYS(level_in_range, level <= LevelW'(KT_VRD_DEPTH))
  `KT_ASSERT(push_reserved_zero, push_i |-> (data_i.rsvd == '0))
  `KT_ASSERT_KNOWN(valid_known, m_vrd_tvalid_o)
  // Checked from the second edge in reset, because the flops are unknown until
  // a simulation without a reset edge meets its first clock
  `KT_ASSERT(valid_low_in_reset, !rst_ni && !$past(rst_ni) |-> !m_vrd_tvalid_o, clk_i, 1'b1)
  `KT_COVER(held_when_full, full && !m_vrd_tready_i)

endmodule
