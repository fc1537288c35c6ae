// ACL verdict queue in front of the m_avd stream, with issue credits.
`include "kt_assert.svh"

module kt_acl_out
  import kt_pkg::*;
  import kt_acl_pkg::*;
#(
  parameter int unsigned Depth = KA_OUT_DEPTH
) (
  input logic clk_i,
  input logic rst_ni,

  // Credits and verdicts from the lookup pipeline
  output logic    credit_o,
  input  logic    reserve_i,
  input  logic    push_i,
  input  ka_avd_t avd_i,

  // ACL verdicts
  output logic [KA_AVD_W-1:0] m_avd_tdata_o,
  output logic                m_avd_tvalid_o,
  input  logic                m_avd_tready_i,

  output ka_evt_t evt_o
);

  // Credits bound the verdicts to Depth over the FIFO and the output register
  // together, so the FIFO never fills.
  localparam int unsigned FifoLevelW = $clog2(Depth + 1);
  localparam int unsigned CountW = $clog2(Depth + 1);

  logic    [    CountW-1:0] reserved_q;  // credits taken and not yet pushed
  logic    [    CountW-1:0] held;
  logic                     out_valid_q;
  ka_avd_t                  out_q;
  logic                     fire;
  logic                     out_free;
  logic                     fifo_push;
  logic                     fifo_pop;
  logic                     fifo_valid;
  logic                     fifo_full;
  ka_avd_t                  fifo_head;
  logic    [FifoLevelW-1:0] fifo_level;

  assign fire     = out_valid_q && m_avd_tready_i;
  assign out_free = !out_valid_q || fire;

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  assign held     = CountW'(fifo_level) + CountW'(out_valid_q);
  assign credit_o = (held + reserved_q) < CountW'(Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      case ({
        reserve_i, push_i
      })
        2'b10:   reserved_q <= reserved_q + 1'b1;
        2'b01:   reserved_q <= reserved_q - 1'b1;
        default: reserved_q <= reserved_q;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // QUEUE
  // ---------------------------------------------------------------------------
  // A verdict that finds the FIFO empty and the output register free goes
  // straight to the register.
  assign fifo_push = push_i && (fifo_valid || !out_free);
  assign fifo_pop  = fifo_valid && out_free;

  kt_fifo #(
      .Width($bits(ka_avd_t)),
      .Depth(Depth)
  ) u_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (fifo_push),
    .data_i (avd_i),
    .full_o (fifo_full),
    .pop_i  (fifo_pop),
    .valid_o(fifo_valid),
    .data_o (fifo_head),
    .level_o(fifo_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= fifo_valid || push_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && (fifo_valid || push_i)) begin
      out_q <= fifo_valid ? fifo_head : avd_i;
    end
  end

  assign m_avd_tvalid_o = out_valid_q;
  assign m_avd_tdata_o  = out_q;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    evt_o            = '0;
    evt_o.verdict    = fire;
    evt_o.hit        = fire && out_q.hit;
    evt_o.miss       = fire && !out_q.hit && !out_q.non_ip && !out_q.unparsed;
    evt_o.non_ip     = fire && out_q.non_ip;
    evt_o.unparsed   = fire && out_q.unparsed;
    evt_o.node_error = fire && out_q.error;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(reserve_with_credit, reserve_i |-> credit_o)
  `KT_ASSERT(push_reserved, push_i |-> (reserved_q != '0))
  `KT_ASSERT(fifo_room, fifo_push |-> !fifo_full)
  `KT_ASSERT_ALWAYS(credit_bound, (held + reserved_q) <= CountW'(Depth))
  `KT_ASSERT(push_reserved_zero, push_i |-> (avd_i.reserved == '0))
  `KT_ASSERT(push_known, push_i |-> !$isunknown(avd_i))
  `KT_ASSERT(avd_hold, m_avd_tvalid_o && !m_avd_tready_i |=> m_avd_tvalid_o && $stable
                       (m_avd_tdata_o))
  `KT_ASSERT_KNOWN(valid_known, {m_avd_tvalid_o, credit_o})
  `KT_ASSERT(valid_low_in_reset, !rst_ni && !$past(rst_ni) |-> !m_avd_tvalid_o, clk_i, 1'b1)
  `KT_COVER(queue_full, !credit_o && !m_avd_tready_i)

endmodule
