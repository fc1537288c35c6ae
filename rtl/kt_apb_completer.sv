// APB4 completer with a bank of 64-bit event counters, shared by the register files.
`include "kt_assert.svh"

module kt_apb_completer
  import kt_pkg::*;
#(
  parameter int unsigned                     NumCounters = 2,
  parameter int unsigned                     CntAddW     = 1,        // width of one increment
  parameter logic        [KT_APB_ADDR_W-1:0] CntBase     = 12'h100,
  parameter int unsigned                     HoldMax     = 0         // longest hold, in cycles
) (
  input logic clk_i,
  input logic rst_ni,

  // APB4
  input  logic [KT_APB_ADDR_W-1:0] paddr_i,
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic [KT_APB_DATA_W-1:0] pwdata_i,
  input  logic [              3:0] pstrb_i,
  input  logic [              2:0] pprot_i,
  output logic [KT_APB_DATA_W-1:0] prdata_o,
  output logic                     pready_o,
  output logic                     pslverr_o,

  // Block side, decoded by the block from paddr_i
  input  logic                     hold_i,        // keep the access phase waiting
  input  logic                     mapped_i,
  input  logic                     read_only_i,
  input  logic                     write_only_i,
  input  logic                     refuse_i,      // the block's own checks failed
  input  logic [KT_APB_DATA_W-1:0] rdata_i,
  output logic                     access_o,      // the access phase ends at this edge
  output logic                     wr_en_o,
  output logic                     rd_en_o,

  // Counter increments, added at the next edge
  input logic [NumCounters-1:0][CntAddW-1:0] cnt_add_i
);

  // ---------------------------------------------------------------------------
  // COUNTER MAP
  // ---------------------------------------------------------------------------
  // Counter c has its low word at CntBase + 8c and its high word 4 above
  localparam int unsigned AddrW = KT_APB_ADDR_W;
  localparam int unsigned HalfW = KT_APB_DATA_W;
  localparam int unsigned CntIdxW = (NumCounters > 1) ? $clog2(NumCounters) : 1;
  localparam int unsigned PageLsb = CntIdxW + 3;
  localparam logic [3:0] StrbAll = 4'hF;

  if (CntBase[PageLsb-1:0] != '0) begin : g_bad_base
    $error("CntBase must be aligned to the counter page");
  end

  if (CntAddW > HalfW) begin : g_bad_add
    $error("an increment is wider than a counter word");
  end

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                   access;
  logic                   strb_all;
  logic                   err;
  logic                   block_err;
  logic                   cnt_err;

  logic                   sel_cnt;
  logic                   sel_high;
  logic [    CntIdxW-1:0] cnt_idx;
  logic                   cnt_write_low;
  logic                   cnt_write_high;
  logic                   cnt_read_low;

  logic [      HalfW-1:0] low_q          [NumCounters];
  logic [      HalfW-1:0] high_q         [NumCounters];
  logic [      HalfW-1:0] latch_q;
  logic                   latch_carry_q;
  logic [NumCounters-1:0] carry_q;
  logic                   write_q;
  logic [    CntIdxW-1:0] write_idx_q;
  logic [      HalfW-1:0] wdata_q;
  logic [    CntAddW-1:0] write_add;
  logic [        HalfW:0] write_sum;
  logic                   carry_word;
  logic [      HalfW-1:0] low_rdata;
  logic [      HalfW-1:0] high_rdata;
  logic [      HalfW-1:0] high_word;
  logic [    CntAddW-1:0] add_sel;
  logic [      HalfW-1:0] rdata;
  logic                   unused_prot;

  // ---------------------------------------------------------------------------
  // ACCESS
  // ---------------------------------------------------------------------------
  // The internal reset gates pready_o, so an access that starts in reset is
  // held until the block leaves it.
  assign pready_o = rst_ni && !hold_i;
  assign access = psel_i && penable_i && pready_o;
  assign access_o = access;
  assign strb_all = (pstrb_i == StrbAll);
  assign unused_prot = ^pprot_i;

  // COUNTER DECODE
  assign cnt_idx = paddr_i[PageLsb-1:3];
  assign sel_high = paddr_i[2];
  assign sel_cnt = (paddr_i[AddrW-1:PageLsb] == CntBase[AddrW-1:PageLsb])
      && ({1'b0, cnt_idx} < (CntIdxW + 1)'(NumCounters)) && (paddr_i[1:0] == 2'b00);

  // RESPONSE
  assign block_err = !mapped_i || refuse_i || (pwrite_i ? (read_only_i || !strb_all) : write_only_i);
  assign cnt_err = pwrite_i && !strb_all;
  assign err = sel_cnt ? cnt_err : block_err;

  assign wr_en_o = access && pwrite_i && !err && !sel_cnt;
  assign rd_en_o = access && !pwrite_i && !err && !sel_cnt;
  assign pslverr_o = access && err;

  assign rdata = sel_cnt ? (sel_high ? high_rdata : low_rdata) : rdata_i;
  assign prdata_o = (access && !pwrite_i && !err) ? rdata : '0;

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  // All counters share one high-word latch. A low-word read loads it with the
  // high word of the same count, and a high-word read returns it. A high-word
  // write loads it too, and a low-word write stores it with the written word
  // as one 64-bit value, so software presets a counter high word first.
  assign cnt_write_low = access && pwrite_i && sel_cnt && !sel_high && strb_all;
  assign cnt_write_high = access && pwrite_i && sel_cnt && sel_high && strb_all;
  assign cnt_read_low = access && !pwrite_i && sel_cnt && !sel_high;

  always_comb begin
    low_rdata  = '0;
    high_word  = '0;
    carry_word = 1'b0;
    add_sel    = '0;
    for (int c = 0; c < NumCounters; c++) begin
      if (cnt_idx == CntIdxW'(c)) begin
        low_rdata  = low_q[c];
        high_word  = high_q[c];
        carry_word = carry_q[c];
        add_sel    = cnt_add_i[c];
      end
    end
  end

  // A count whose carry is still on its way to the high word is latched with
  // the carry beside it, and the latch adds it in the next cycle. APB puts a
  // setup phase before the next access, so no access ever sees the latch
  // unresolved.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_q       <= '0;
      latch_carry_q <= 1'b0;
    end else if (cnt_write_high) begin
      latch_q       <= pwdata_i;
      latch_carry_q <= 1'b0;
    end else if (cnt_read_low) begin
      latch_q       <= high_word;
      latch_carry_q <= carry_word;
    end else if (latch_carry_q) begin
      latch_q       <= latch_q + 1'b1;
      latch_carry_q <= 1'b0;
    end
  end

  assign high_rdata = latch_q;

  // LOW-WORD WRITE
  // The write is registered and lands in the cycle after its access phase,
  // which keeps the address decode off the counters' inputs. The written
  // word then takes that cycle's increment on an adder of its own, so of all
  // increments only the one that lands at the end of the access phase is
  // lost, as if the write had won there. The latch cannot change in that
  // cycle either.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q     <= 1'b0;
      write_idx_q <= '0;
      wdata_q     <= '0;
    end else begin
      write_q <= cnt_write_low;
      if (cnt_write_low) begin
        write_idx_q <= cnt_idx;
        wdata_q     <= pwdata_i;
      end
    end
  end

  always_comb begin
    write_add = '0;
    for (int c = 0; c < NumCounters; c++) begin
      if (write_idx_q == CntIdxW'(c)) begin
        write_add = cnt_add_i[c];
      end
    end
  end

  assign write_sum = {1'b0, wdata_q} + (HalfW + 1)'(write_add);

  // INCREMENT
  // The low word adds the increment and registers its carry, and the high
  // word takes the carry one cycle later, so no path holds more than one
  // 32-bit add. A carry pending for a count that a write replaces is dropped.
  for (genvar c = 0; c < NumCounters; c++) begin : g_counter
    logic           write_this;
    logic [HalfW:0] low_sum;
    logic [HalfW:0] low_next;

    assign write_this = write_q && (write_idx_q == CntIdxW'(c));
    assign low_sum = {1'b0, low_q[c]} + (HalfW + 1)'(cnt_add_i[c]);
    assign low_next = write_this ? write_sum : low_sum;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        low_q[c]   <= '0;
        high_q[c]  <= '0;
        carry_q[c] <= 1'b0;
      end else begin
        carry_q[c] <= low_next[HalfW];
        if (write_this || (cnt_add_i[c] != '0)) begin
          low_q[c] <= low_next[HalfW-1:0];
        end
        if (write_this) begin
          high_q[c] <= latch_q;
        end else if (carry_q[c]) begin
          high_q[c] <= high_q[c] + 1'b1;
        end
      end
    end

    `KT_COVER(carry_into_high, carry_q[c] && !write_this)
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // APB protocol seen from the completer. An access held in reset continues
  // into the first cycle out of reset without a new setup phase.
  `KT_ASSERT(apb_enable_order, psel_i && penable_i |-> $past(psel_i && (!penable_i || !pready_o)))
  `KT_ASSERT(apb_setup_then_access, psel_i && !penable_i |=> psel_i && penable_i)
  `KT_ASSERT(apb_addr_stable, psel_i && penable_i |-> $stable(paddr_i) && $stable(pwrite_i))
  // Write data and strobes are held on writes only
  `KT_ASSERT(apb_data_stable, psel_i && penable_i && pwrite_i |-> $stable(pwdata_i))
  `KT_ASSERT(apb_strb_stable, psel_i && penable_i && pwrite_i |-> $stable(pstrb_i))
  `KT_ASSERT_KNOWN(apb_ctrl_known, {psel_i, penable_i})
  `KT_ASSERT(apb_resp_known, access |-> !$isunknown({pslverr_o, pwrite_i, paddr_i}))

  // The block leaves the counter words to the completer
  `KT_ASSERT_ALWAYS(counter_words_free, !(psel_i && sel_cnt && mapped_i))

  // Every hold ends within HoldMax cycles
  if (HoldMax == 0) begin : g_no_hold
    `KT_ASSERT_ALWAYS(never_held, !(psel_i && penable_i && hold_i))
  end else begin : g_hold
    `KT_ASSERT(hold_bounded, $rose(psel_i && penable_i && hold_i) |-> ##[1:HoldMax] !hold_i)
    `KT_COVER(access_held, psel_i && penable_i && hold_i)
  end

  // Delayed writes and latch carries land outside every access phase
  `KT_ASSERT_ALWAYS(write_outside_access, !(write_q && psel_i && penable_i))
  `KT_ASSERT_ALWAYS(latch_carry_outside_access, !(latch_carry_q && psel_i && penable_i))

  `KT_COVER(low_read_on_increment, cnt_read_low && (add_sel != '0))
  `KT_COVER(low_write_on_increment, cnt_write_low && (add_sel != '0))
  `KT_COVER(high_write, cnt_write_high)
  `KT_COVER(low_read_on_carry, cnt_read_low && carry_word)

endmodule
