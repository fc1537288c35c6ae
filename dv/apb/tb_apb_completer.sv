// APB completer testbench: a small register block and three counters against a model.

module tb_apb_completer;
  import kt_pkg::*;

  // ---------------------------------------------------------------------------
  // MAP OF THE TEST BLOCK
  // ---------------------------------------------------------------------------
  localparam logic [11:0] PLAIN = 12'h000;  // read and write
  localparam logic [11:0] CONST = 12'h004;  // read only
  localparam logic [11:0] PUSH = 12'h008;  // write only
  localparam logic [11:0] CHECKED = 12'h00C;  // write refused with bit 31 set
  localparam logic [11:0] SLOW = 12'h010;  // held for hold_target cycles
  localparam logic [31:0] ConstValue = 32'h1234_5678;

  localparam int NumCnt = 3;
  localparam int AddW = 5;
  localparam logic [11:0] CNT_BASE = 12'h040;  // low word of c at 0x040 + 8c, high word 4 above
  localparam int MaxHold = 6;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  `include "apb_driver.svh"

  logic                           hold;
  logic                           mapped;
  logic                           read_only;
  logic                           write_only;
  logic                           refuse;
  logic [  31:0]                  rdata;
  logic                           access;
  logic                           wr_en;
  logic                           rd_en;
  logic [NumCnt-1:0][AddW-1:0] cnt_add = '0;

  kt_apb_completer #(
      .NumCounters(NumCnt),
      .CntAddW    (AddW),
      .CntBase    (CNT_BASE),
      .HoldMax    (MaxHold)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .paddr_i     (paddr),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .hold_i      (hold),
      .mapped_i    (mapped),
      .read_only_i (read_only),
      .write_only_i(write_only),
      .refuse_i    (refuse),
      .rdata_i     (rdata),
      .access_o    (access),
      .wr_en_o     (wr_en),
      .rd_en_o     (rd_en),
      .cnt_add_i   (cnt_add)
  );

  // TEST BLOCK
  // Decodes paddr itself and writes only on wr_en, as a register file does
  logic [31:0] plain_q;
  logic [31:0] push_q;
  logic [31:0] checked_q;
  logic [31:0] slow_q;
  int          hold_target = 0;
  int          held_q;

  always_comb begin
    mapped     = (paddr == PLAIN) || (paddr == CONST) || (paddr == PUSH) || (paddr == CHECKED)
        || (paddr == SLOW);
    read_only  = (paddr == CONST);
    write_only = (paddr == PUSH);
    refuse     = pwrite && (paddr == CHECKED) && pwdata[31];
    hold       = psel && penable && (paddr == SLOW) && (held_q < hold_target);
    case (paddr)
      PLAIN:   rdata = plain_q;
      CONST:   rdata = ConstValue;
      CHECKED: rdata = checked_q;
      SLOW:    rdata = slow_q;
      default: rdata = 32'hDEAD_0000 | 32'(paddr);  // never seen outside the map
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_q   <= '0;
      push_q    <= '0;
      checked_q <= '0;
      slow_q    <= '0;
      held_q    <= 0;
    end else begin
      held_q <= hold ? held_q + 1 : (psel && penable ? held_q : 0);
      if (wr_en) begin
        case (paddr)
          PLAIN:   plain_q <= pwdata;
          PUSH:    push_q <= pwdata;
          CHECKED: checked_q <= pwdata;
          SLOW:    slow_q <= pwdata;
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  logic [63:0] m_cnt           [NumCnt];
  logic [31:0] m_latch;
  logic [31:0] m_plain;
  logic [31:0] m_push;
  logic [31:0] m_checked;
  logic [31:0] m_slow;
  bit          pend_latch = 1'b0;
  logic [31:0] pend_latch_value;
  int          waited;  // cycles the last access phase was held
  bit          reset_in_access;

  int          n_pass = 0;
  int          n_fail = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("%0t ERROR %s", $time, what);
    end
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NumCnt; c++) m_cnt[c] = '0;
    m_latch    = '0;
    m_plain    = '0;
    m_push     = '0;
    m_checked  = '0;
    m_slow     = '0;
    pend_wr    = 1'b0;
    pend_latch = 1'b0;
  endfunction

  function automatic bit is_cnt(input logic [11:0] a);
    return (a >= CNT_BASE) && (int'(a) < int'(CNT_BASE) + 8 * NumCnt) && (a[1:0] == 0);
  endfunction

  function automatic int cnt_of(input logic [11:0] a);
    return (int'(a) - int'(CNT_BASE)) / 8;
  endfunction

  function automatic bit is_high(input logic [11:0] a);
    return a[2];
  endfunction

  function automatic bit exp_err(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                 input logic [3:0] strb);
    if (is_cnt(a)) return wr && strb != 4'hF;
    case (a)
      PLAIN, SLOW: return wr && strb != 4'hF;
      CONST:       return wr;
      PUSH:        return !wr || strb != 4'hF;
      CHECKED:     return wr && (strb != 4'hF || d[31]);
      default:     return 1;
    endcase
  endfunction

  function automatic logic [31:0] exp_read(input logic [11:0] a);
    if (is_cnt(a)) return is_high(a) ? m_latch : m_cnt[cnt_of(a)][31:0];
    case (a)
      PLAIN:   return m_plain;
      CONST:   return ConstValue;
      CHECKED: return m_checked;
      SLOW:    return m_slow;
      default: return 32'hx;
    endcase
  endfunction

  // A write of a low word stores the latch above the written word, and wins
  // over an increment in the same cycle
  function automatic void model_write(input logic [11:0] a, input logic [31:0] d);
    if (is_cnt(a)) begin
      if (is_high(a)) m_latch = d;
      else m_cnt[cnt_of(a)] = {m_latch, d};
    end
    case (a)
      PLAIN:   m_plain = d;
      PUSH:    m_push = d;
      CHECKED: m_checked = d;
      SLOW:    m_slow = d;
      default: ;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int c = 0; c < NumCnt; c++) m_cnt[c] += 64'(cnt_add[c]);
      if (pend_wr) begin
        model_write(pend_addr, pend_data);
        pend_wr = 1'b0;
      end
      if (pend_latch) begin
        m_latch    = pend_latch_value;
        pend_latch = 1'b0;
      end
    end
  end

  // Read data and the block strobes in the cycle that ends the access
  function automatic void check_response(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                         input logic [3:0] strb, input bit e_err);
    logic [31:0] e_rd;
    e_rd = exp_read(a);
    if (!wr && !e_err) begin
      check(prdata === e_rd, $sformatf("read 0x%03h got 0x%08h expected 0x%08h", a, prdata, e_rd));
    end else begin
      check(prdata === 32'h0, $sformatf("prdata 0x%08h on a write or refused read", prdata));
    end
    check(access === 1'b1, "access_o low in the last cycle of an access");
    check(wr_en === (wr && !e_err && !is_cnt(a)), $sformatf("wr_en %b for 0x%03h", wr_en, a));
    check(rd_en === (!wr && !e_err && !is_cnt(a)), $sformatf("rd_en %b for 0x%03h", rd_en, a));
    if (a == SLOW && !reset_in_access) begin
      check(waited == hold_target, $sformatf(
            "access held %0d cycles, the block asked for %0d", waited, hold_target));
    end
    if (!wr && is_cnt(a) && !is_high(a)) begin
      pend_latch       = 1'b1;
      pend_latch_value = m_cnt[cnt_of(a)][63:32];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // EVERY-CYCLE CHECKS
  // ---------------------------------------------------------------------------
  initial begin
    forever begin
      @(posedge clk);
      #8;
      if (!rst_n) begin
        check(!pready, "pready high in reset");
      end else if (psel && penable) begin
        check(pready === !hold, $sformatf("pready %b with hold %b", pready, hold));
        if (hold) begin
          check(!access && !wr_en && !rd_en && !pslverr && prdata === '0,
                "strobes or response in a held cycle");
        end
      end else begin
        check(!access && !wr_en && !rd_en && !pslverr, "strobes outside an access phase");
      end
    end
  end

  always @(posedge clk) begin
    if (psel && !penable) waited <= 0;
    else if (psel && penable && !pready) waited <= waited + 1;
    if (psel && !penable) reset_in_access <= 1'b0;
    else if (!rst_n) reset_in_access <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] low_word(input int c);
    return CNT_BASE + 12'(8 * c);
  endfunction

  function automatic logic [11:0] high_word(input int c);
    return CNT_BASE + 12'(8 * c + 4);
  endfunction

  // A read or write whose access phase meets one increment of counter c
  task automatic access_with_add(input logic [11:0] a, input bit write, input logic [31:0] d,
                                 input int c, input int add, output logic [31:0] data);
    bit err;
    fork
      apb(a, write, d, 4'hF, data, err);
      begin
        step();  // setup phase
        cnt_add[c] = AddW'(add);
        step();
        cnt_add[c] = '0;
      end
    join
  endtask

  // A read or write whose setup phase meets one increment of counter c
  task automatic access_after_add(input logic [11:0] a, input bit write, input logic [31:0] d,
                                  input int c, input int add, output logic [31:0] data);
    bit err;
    fork
      apb(a, write, d, 4'hF, data, err);
      begin
        cnt_add[c] = AddW'(add);
        step();
        cnt_add[c] = '0;
      end
    join
  endtask

  task automatic preset(input int c, input logic [63:0] value);
    wr_is(high_word(c), value[63:32], 1'b0);
    wr_is(low_word(c), value[31:0], 1'b0);
  endtask

  task automatic read_count(input int c, output logic [63:0] value);
    logic [31:0] low;
    logic [31:0] high;
    rd(low_word(c), low);
    rd(high_word(c), high);
    value = {high, low};
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    $display("reset values");
    rd_is(PLAIN, 32'h0);
    rd_is(CONST, ConstValue);
    rd_is(CHECKED, 32'h0);
    rd_is(SLOW, 32'h0);
    for (int c = 0; c < NumCnt; c++) begin
      rd_is(low_word(c), 32'h0);
      rd_is(high_word(c), 32'h0);
    end
  endtask

  task automatic test_decode();
    logic [11:0] unmapped[$];
    $display("decode and PSLVERR");
    wr_is(PLAIN, 32'hA5A5_0001, 1'b0);
    rd_is(PLAIN, 32'hA5A5_0001);
    wr_is(PLAIN, 32'h0, 1'b1, 4'h7);
    rd_is(PLAIN, 32'hA5A5_0001);
    wr_is(CONST, 32'h0, 1'b1);
    wr_is(PUSH, 32'h0000_0077, 1'b0);
    check(push_q == 32'h77, "write-only register written");
    rd_err(PUSH);
    wr_is(PUSH, 32'h0, 1'b1, 4'hE);
    wr_is(CHECKED, 32'h7FFF_FFFF, 1'b0);
    wr_is(CHECKED, 32'h8000_0000, 1'b1);
    rd_is(CHECKED, 32'h7FFF_FFFF);
    unmapped = '{12'h014, 12'h03C, 12'h058, 12'h05C, 12'h060, 12'h0C0, 12'hFFC, 12'h041, 12'h046,
                 12'h002};
    foreach (unmapped[i]) begin
      rd_err(unmapped[i]);
      wr_is(unmapped[i], 32'h0, 1'b1);
    end

    // Counter words take writes with all strobes only
    preset(2, 64'h0000_0003_0000_0004);
    wr_is(high_word(2), 32'h9999_9999, 1'b1, 4'h3);
    wr_is(low_word(2), 32'h9999_9999, 1'b1, 4'h8);
    rd_is(low_word(2), 32'h0000_0004);
    rd_is(high_word(2), 32'h0000_0003);
  endtask

  task automatic rd_err(input logic [11:0] a);
    logic [31:0] data;
    bit err;
    apb(a, 1'b0, '0, 4'h0, data, err);
    check(err, $sformatf("read 0x%03h not refused", a));
  endtask

  // APB4 gives PWDATA no meaning on a read, so it may change between the
  // phases and the read must still complete at once with its data
  task automatic test_read_data_free();
    logic [31:0] data;
    bit          err;
    $display("reads with PWDATA changing");
    wr_is(PLAIN, 32'h0F1E_2D3C, 1'b0);
    apb_read_pwdata(PLAIN, 32'h1234_5678, 32'h9ABC_DEF0, data, err);
    check(!err && data === 32'h0F1E_2D3C && waited == 0, $sformatf(
          "plain read with PWDATA changing: 0x%08h, pslverr %0b, %0d waits", data, err, waited));
    apb_read_pwdata(CONST, 32'h1234_5678, 32'h9ABC_DEF0, data, err);
    check(!err && data === ConstValue && waited == 0, $sformatf(
          "constant read with PWDATA changing: 0x%08h, pslverr %0b, %0d waits", data, err, waited));

    // Counter pair, low word first
    preset(2, 64'h0000_0006_8000_0001);
    apb_read_pwdata(low_word(2), 32'h1234_5678, 32'h9ABC_DEF0, data, err);
    check(!err && data === 32'h8000_0001 && waited == 0, $sformatf(
          "low word read with PWDATA changing: 0x%08h, pslverr %0b, %0d waits", data, err, waited));
    apb_read_pwdata(high_word(2), 32'h1234_5678, 32'h9ABC_DEF0, data, err);
    check(!err && data === 32'h0000_0006 && waited == 0, $sformatf(
          "high word read with PWDATA changing: 0x%08h, pslverr %0b, %0d waits", data, err, waited));
  endtask

  task automatic test_hold();
    $display("held accesses");
    for (int h = 0; h <= MaxHold; h++) begin
      hold_target = h;
      wr_is(SLOW, 32'(h) << 8 | 32'hC, 1'b0);
      rd_is(SLOW, 32'(h) << 8 | 32'hC);
      wr_is(SLOW, 32'hFFFF_FFFF, 1'b1, 4'h1);  // refused only when it ends
    end
    hold_target = 0;
  endtask

  task automatic test_counter_rules();
    logic [31:0] data;
    logic [63:0] value;
    $display("counter rules");

    // Low word read in the cycle of an increment that carries into bit 32:
    // the pair read is the count before the increment
    preset(1, 64'h0000_0005_FFFF_FFFE);
    access_with_add(low_word(1), 1'b0, '0, 1, 3, data);
    check(data === 32'hFFFF_FFFE, $sformatf("low word 0x%08h during a carry", data));
    rd_is(high_word(1), 32'h0000_0005);
    rd_is(low_word(1), 32'h0000_0001);
    rd_is(high_word(1), 32'h0000_0006);

    // Low word read in the cycle right after an increment carried out of it
    preset(1, 64'h0000_0009_FFFF_FFFE);
    access_after_add(low_word(1), 1'b0, '0, 1, 3, data);
    check(data === 32'h0000_0001, $sformatf("low word 0x%08h after a carry", data));
    rd_is(high_word(1), 32'h0000_000A);

    // Low word writes in the cycle right after a carry and in the cycle of
    // one, whose carry belongs to the count the write replaces
    for (int phase = 0; phase < 2; phase++) begin
      preset(1, 64'h0000_0009_FFFF_FFFE);
      wr_is(high_word(1), 32'h0000_0020, 1'b0);
      if (phase == 0) access_after_add(low_word(1), 1'b1, 32'h0000_0030, 1, 3, data);
      else access_with_add(low_word(1), 1'b1, 32'h0000_0030, 1, 3, data);
      read_count(1, value);
      check(value === 64'h0000_0020_0000_0030, $sformatf(
            "count 0x%016h after a write in phase %0d", value, phase));
    end

    // Carry between the two reads of one count
    preset(0, 64'h0000_00AB_FFFF_FFF0);
    rd_is(low_word(0), 32'hFFFF_FFF0);
    cnt_add[0] = AddW'(31);
    step();
    cnt_add[0] = '0;
    rd_is(high_word(0), 32'h0000_00AB);
    read_count(0, value);
    check(value === 64'h0000_00AC_0000_000F, $sformatf("count 0x%016h after the carry", value));

    // Preset near 2^64, wrapped by increments
    preset(2, 64'hFFFF_FFFF_FFFF_FFF0);
    read_count(2, value);
    check(value === 64'hFFFF_FFFF_FFFF_FFF0, $sformatf("preset read back as 0x%016h", value));
    cnt_add[2] = AddW'(31);
    step();
    cnt_add[2] = AddW'(2);
    step();
    cnt_add[2] = '0;
    read_count(2, value);
    check(value === 64'h0000_0000_0000_0011, $sformatf("count 0x%016h after the wrap", value));

    // Low word write in the cycle of an increment: the write wins
    wr_is(high_word(1), 32'h0000_0077, 1'b0);
    access_with_add(low_word(1), 1'b1, 32'h0000_0100, 1, 7, data);
    read_count(1, value);
    check(value === 64'h0000_0077_0000_0100, $sformatf("count 0x%016h after a write", value));

    // High word write in the cycle of an increment only loads the latch
    access_with_add(high_word(1), 1'b1, 32'h0000_0042, 1, 9, data);
    rd_is(high_word(1), 32'h0000_0042);
    read_count(1, value);
    check(value === 64'h0000_0077_0000_0109, $sformatf("count 0x%016h after a high write", value));

    // A low-word read between the two words of a preset replaces the latch
    wr_is(high_word(0), 32'h0000_0055, 1'b0);
    rd_is(low_word(2), 32'h0000_0011);
    wr_is(low_word(0), 32'h0000_0001, 1'b0);
    read_count(0, value);
    check(value === 64'h0000_0000_0000_0001, $sformatf("count 0x%016h after a split preset", value));

    // Clear
    preset(1, 64'h0);
    read_count(1, value);
    check(value === 64'h0, "counter cleared");
  endtask

  // Random increments on every counter against random accesses
  bit traffic_on = 1'b0;

  task automatic traffic();
    forever begin
      @(posedge clk);
      #1;
      if (!traffic_on) begin
        cnt_add = '0;
        break;
      end
      for (int c = 0; c < NumCnt; c++) begin
        cnt_add[c] = ($urandom_range(0, 2) == 0) ? '0 : AddW'($urandom);
      end
    end
  endtask

  task automatic random_accesses(input int n);
    logic [11:0] a;
    logic [31:0] d;
    logic [31:0] data;
    logic [ 3:0] s;
    bit          err;
    for (int i = 0; i < n; i++) begin
      case ($urandom_range(0, 5))
        0, 1, 2: a = CNT_BASE + 12'(4 * $urandom_range(0, 2 * NumCnt));
        3:       a = 12'(4 * $urandom_range(0, 5));
        4:       a = 12'($urandom_range(0, 127));
        default: a = 12'($urandom);
      endcase
      d = $urandom;
      // High words near all ones make the counters wrap within the run
      if (is_cnt(a) && $urandom_range(0, 1) == 0) d = d | 32'hFFFF_FF00;
      s = ($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hF;
      hold_target = $urandom_range(0, MaxHold);
      apb(a, $urandom_range(0, 1) == 1, d, s, data, err);
    end
    hold_target = 0;
  endtask

  task automatic test_random();
    $display("random accesses and increments");
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    random_accesses(4000);
    traffic_on = 1'b0;
    step(2);
    for (int c = 0; c < NumCnt; c++) begin
      logic [63:0] value;
      read_count(c, value);
    end
  endtask

  task automatic test_reset();
    $display("reset");
    // An access held over reset completes in the first cycle out of it
    rst_n   = 1'b0;
    paddr   = PLAIN;
    pwrite  = 1'b1;
    pwdata  = 32'h0000_1234;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    step(2);
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && pslverr === 1'b0, "held write completes after reset");
    pend_wr   = 1'b1;
    pend_addr = PLAIN;
    pend_data = 32'h0000_1234;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    rd_is(PLAIN, 32'h0000_1234);

    // Reset in traffic clears every counter and the latch
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    fork
      random_accesses(100);
      begin
        step(120);
        #2;
        rst_n = 1'b0;
        #10;
        rst_n = 1'b1;
      end
    join
    traffic_on = 1'b0;
    step(2);
    reset_block();
    test_reset_values();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model_reset();
    step(3);
    rst_n = 1'b1;
    test_reset_values();
    test_decode();
    test_read_data_free();
    test_hold();
    test_counter_rules();
    test_random();
    test_reset();
    step(5);
    $display("apb completer: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0 || n_pass < 1000) $fatal(1, "APB completer test failed");
    $finish;
  end

endmodule
