// Policer register file testbench with a model written from the register map.

module tb_pol_regs;
  import kt_pkg::*;
  import kt_pol_pkg::*;

  // ---------------------------------------------------------------------------
  // MAP FROM THE SPECIFICATION
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] MAX_TOL = 12'h00C;
  localparam logic [11:0] CLASS_BASE = 12'h040;
  localparam logic [11:0] PROF_BASE = 12'h080;
  localparam logic [11:0] CNT_BASE = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4B50_0101;

  localparam int NumCnt = 16;
  localparam int PKTS_GREEN = 0;
  localparam int BYTES_GREEN = 3;
  localparam int DROP_RED = 6;
  localparam int DROP_PACE = 7;
  localparam int SHARED = 8;
  localparam int UNMETERED = 9;
  localparam int NOT_KEYED = 10;
  localparam int IN_STALLS = 11;
  localparam int SCRUB_INV = 12;
  localparam int TIME_STEPS = 13;
  localparam int LEN_SAT = 14;
  localparam int PVD_OUT = 15;

  localparam int MaxTolCycles = 16;  // MAX_TOL follows a commit within this
  localparam int CntLatencyMax = 5;  // counted at most four cycles after the event's cycle
  localparam int Hist = 8;

  function automatic logic [11:0] class_addr(input int c);
    return CLASS_BASE + 12'(4 * c);
  endfunction

  function automatic logic [11:0] prof_t_addr(input int p);
    return PROF_BASE + 12'(8 * p);
  endfunction

  function automatic logic [11:0] prof_tol_addr(input int p);
    return PROF_BASE + 12'(8 * p + 4);
  endfunction

  // Counter c has its low word at 0x100 + 8c and its high word 4 above
  function automatic logic [11:0] cnt_low(input int c);
    return CNT_BASE + 12'(8 * c);
  endfunction

  function automatic logic [11:0] cnt_high(input int c);
    return CNT_BASE + 12'(8 * c + 4);
  endfunction

  function automatic logic [31:0] t_word(input int man, input int exp);
    return (32'(exp) << 16) | 32'(man);
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  `include "apb_driver.svh"

  kp_cfg_t                           cfg;
  kp_class_map_t                     class_map;
  kp_profile_set_t                   profiles;
  logic            [   KP_TOL_W-1:0] max_tol;
  logic                              init_done = 1'b0;
  logic                              step_busy = 1'b0;
  kp_evt_t                           evt = '0;

  kt_pol_regs u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .paddr_i    (paddr),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .cfg_o      (cfg),
      .class_map_o(class_map),
      .profiles_o (profiles),
      .max_tol_o  (max_tol),
      .init_done_i(init_done),
      .step_busy_i(step_busy),
      .evt_i      (evt)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  logic [31:0] m_ctrl;
  logic [31:0] m_class     [16];
  logic [31:0] m_prof_t    [16];  // committed MAN and EXP as PROF_T reads them
  logic [31:0] m_prof_tol  [16];
  logic [31:0] m_shadow_t  [16];

  // Counters as they would read if each event landed d cycles after the
  // cycle it happened in, for every d up to CntLatencyMax, with the high-word
  // latch for each d. m_amount holds the last cycles' increments by cycle
  // number modulo Hist.
  logic [63:0] m_cnt       [1:CntLatencyMax] [NumCnt];
  logic [31:0] m_latch     [1:CntLatencyMax];
  logic [63:0] m_amount    [NumCnt] [Hist];
  bit          pend_latch;
  logic [31:0] pend_latch_value[1:CntLatencyMax];
  bit          lat_ok      [1:CntLatencyMax];
  longint      cyc = 0;
  longint      last_commit = -1000;

  int          n_pass = 0;
  int          n_fail = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 30) $display("%0t ERROR %s", $time, what);
    end
  endfunction

  function automatic void model_reset();
    m_ctrl = '0;
    for (int i = 0; i < 16; i++) begin
      m_class[i]    = '0;
      m_prof_t[i]   = '0;
      m_prof_tol[i] = '0;
      m_shadow_t[i] = '0;
    end
    for (int c = 0; c < NumCnt; c++) begin
      for (int d = 1; d <= CntLatencyMax; d++) m_cnt[d][c] = '0;
      for (int h = 0; h < Hist; h++) m_amount[c][h] = '0;
    end
    for (int d = 1; d <= CntLatencyMax; d++) m_latch[d] = '0;
    pend_wr    = 1'b0;
    pend_latch = 1'b0;
  endfunction

  function automatic bit is_class(input logic [11:0] a);
    return (a >= CLASS_BASE) && (a < PROF_BASE) && (a[1:0] == 0);
  endfunction

  function automatic bit is_prof_t(input logic [11:0] a);
    return (a >= PROF_BASE) && (a < CNT_BASE) && (a[2:0] == 0);
  endfunction

  function automatic bit is_prof_tol(input logic [11:0] a);
    return (a >= PROF_BASE) && (a < CNT_BASE) && (a[2:0] == 4);
  endfunction

  function automatic bit is_cnt(input logic [11:0] a);
    return (a >= CNT_BASE) && (int'(a) < int'(CNT_BASE) + 8 * NumCnt) && (a[1:0] == 0);
  endfunction

  function automatic bit is_cnt_high(input logic [11:0] a);
    return is_cnt(a) && a[2];
  endfunction

  function automatic int cnt_of(input logic [11:0] a);
    return int'(a[6:3]);
  endfunction

  function automatic bit is_mapped(input logic [11:0] a);
    return (a == ID) || (a == CTRL) || (a == STATUS) || (a == MAX_TOL) || is_class(a)
        || is_prof_t(a) || is_prof_tol(a) || is_cnt(a);
  endfunction

  function automatic bit is_ro(input logic [11:0] a);
    return (a == ID) || (a == STATUS) || (a == MAX_TOL);
  endfunction

  // The profile range rule, 16383 * MAN * 2^EXP + TOL * 2^24 >= 2^56, in wide arithmetic
  function automatic bit out_of_range(input logic [31:0] t, input logic [31:0] tol);
    logic [127:0] sum;
    sum = (128'(16383) * 128'(t[15:0])) << t[20:16];
    sum = sum + (128'(tol[29:0]) << 24);
    return sum >= (128'(1) << 56);
  endfunction

  function automatic bit exp_err(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                 input logic [3:0] strb);
    if (!is_mapped(a)) return 1;
    if (!wr) return 0;
    if (is_ro(a) || strb != 4'hF) return 1;
    if (is_prof_tol(a)) return out_of_range(m_shadow_t[int'(a[6:3])], d);
    return 0;
  endfunction

  function automatic logic [31:0] model_max_tol();
    logic [31:0] m = '0;
    for (int p = 0; p < 16; p++) if (m_prof_tol[p] > m) m = m_prof_tol[p];
    return m;
  endfunction

  // A low-word write stores the latch above the written word, after the
  // increment of the same edge, so the write wins
  function automatic void model_write(input logic [11:0] a, input logic [31:0] d);
    int i;
    for (int l = 1; l <= CntLatencyMax; l++) begin
      if (is_cnt_high(a)) m_latch[l] = d;
      else if (is_cnt(a)) m_cnt[l][cnt_of(a)] = {m_latch[l], d};
    end
    if (a == CTRL) m_ctrl = d & 32'h3;
    if (is_class(a)) m_class[int'(a[5:2])] = d & 32'hFFF;
    if (is_prof_t(a)) m_shadow_t[int'(a[6:3])] = d & 32'h001F_FFFF;
    if (is_prof_tol(a)) begin
      i = int'(a[6:3]);
      m_prof_t[i] = m_shadow_t[i];
      m_prof_tol[i] = d & 32'h3FFF_FFFF;
      last_commit = cyc;
    end
  endfunction

  // Amount each counter gains from the events of one cycle
  function automatic logic [63:0] evt_amount(input int c, input kp_evt_t e);
    if (c < 3) return (e.pvd_out && int'(e.colour) == c) ? 1 : 0;
    if (c < 6) return (e.pvd_out && int'(e.colour) == c - 3) ? 64'(e.len) : 0;
    case (c)
      DROP_RED:   return 64'(e.drop_red);
      DROP_PACE:  return 64'(e.drop_pace);
      SHARED:     return 64'(e.shared);
      UNMETERED:  return 64'(e.unmetered);
      NOT_KEYED:  return 64'(e.not_keyed);
      IN_STALLS:  return 64'(e.in_stall);
      SCRUB_INV:  return 64'(e.scrub_inv[0]) + 64'(e.scrub_inv[1]);
      TIME_STEPS: return 64'(e.time_step);
      LEN_SAT:    return 64'(e.len_sat);
      PVD_OUT:    return 64'(e.pvd_out);
      default:    return 0;
    endcase
  endfunction

  // Model state changes at the same edges as the design. Cycle n runs from
  // edge n to edge n + 1, and the edge that ends it adds, for each d, the
  // events of cycle n + 1 - d.
  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      for (int c = 0; c < NumCnt; c++) begin
        m_amount[c][cyc%Hist] = evt_amount(c, evt);
        for (int d = 1; d <= CntLatencyMax; d++) begin
          m_cnt[d][c] = m_cnt[d][c] + m_amount[c][(cyc+1-d)%Hist];
        end
      end
      if (pend_wr) begin
        model_write(pend_addr, pend_data);
        pend_wr = 1'b0;
      end
      if (pend_latch) begin
        for (int d = 1; d <= CntLatencyMax; d++) m_latch[d] = pend_latch_value[d];
        pend_latch = 1'b0;
      end
    end
    cyc++;
  end

  // A read in cycle r returns the count with events up to cycle r - d, with
  // one fixed d of 1 to CntLatencyMax over the whole run. A low-word read
  // loads the latch with the high word of the same count.
  function automatic void check_counter(input logic [11:0] a, input logic [31:0] value);
    int c = cnt_of(a);
    bit any = 0;
    logic [31:0] expect_value;
    for (int d = 1; d <= CntLatencyMax; d++) begin
      expect_value = is_cnt_high(a) ? m_latch[d] : m_cnt[d][c][31:0];
      if (expect_value !== value) lat_ok[d] = 0;
      if (expect_value === value) any = 1;
      pend_latch_value[d] = m_cnt[d][c][63:32];
    end
    if (!is_cnt_high(a)) pend_latch = 1'b1;
    check(any, $sformatf("counter word 0x%03h read 0x%08h, model 0x%016h 0x%016h 0x%016h", a, value,
                         m_cnt[1][c], m_cnt[2][c], m_cnt[CntLatencyMax][c]));
  endfunction

  // The count once every latency has caught up, in the model of the first
  // latency that every read so far has fitted. Models of different latencies
  // stay apart after a write that met an increment.
  function automatic int fitted_latency();
    for (int d = 1; d <= CntLatencyMax; d++) if (lat_ok[d]) return d;
    return CntLatencyMax;
  endfunction

  function automatic logic [63:0] settled(input int c);
    return m_cnt[fitted_latency()][c];
  endfunction

  function automatic logic [31:0] settled_low(input int c);
    return m_cnt[fitted_latency()][c][31:0];
  endfunction

  function automatic logic [31:0] settled_high(input int c);
    return m_cnt[fitted_latency()][c][63:32];
  endfunction

  function automatic logic [31:0] exp_read(input logic [11:0] a);
    if (is_class(a)) return m_class[int'(a[5:2])];
    if (is_prof_t(a)) return m_prof_t[int'(a[6:3])];
    if (is_prof_tol(a)) return m_prof_tol[int'(a[6:3])];
    case (a)
      ID:      return ID_VALUE;
      CTRL:    return m_ctrl;
      STATUS:  return {30'h0, step_busy, init_done};
      MAX_TOL: return model_max_tol();
      default: return 32'hx;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // EVERY-CYCLE CHECKS
  // ---------------------------------------------------------------------------
  // Inputs change 1 ns after the edge and outputs are sampled 2 ns before it.
  // The outputs are decoded by the field positions of the map.
  initial begin
    forever begin
      @(posedge clk);
      #8;
      if (!rst_n) begin
        check(!pready, "pready high in reset");
      end else begin
        if (psel && penable) check(pready === 1'b1, "pready low in an access phase");
        check(cfg.port_mode === m_ctrl[0] && cfg.key_v6 === m_ctrl[1], "cfg");
        for (int c = 0; c < 16; c++) begin
          check(class_map[c].a_prof === m_class[c][3:0] && class_map[c].a_en === m_class[c][4]
                && class_map[c].b_prof === m_class[c][8:5] && class_map[c].b_en === m_class[c][9]
                && class_map[c].b_pacer === m_class[c][10]
                && class_map[c].red_drop === m_class[c][11], $sformatf("class_map_o[%0d]", c));
        end
        for (int p = 0; p < 16; p++) begin
          check(profiles[p].man === m_prof_t[p][15:0] && profiles[p].exp === m_prof_t[p][20:16]
                && profiles[p].tol === m_prof_tol[p][29:0], $sformatf(
                "profiles_o[%0d] {%h %h %h}, model {%h %h %h}", p, profiles[p].man,
                profiles[p].exp, profiles[p].tol, m_prof_t[p][15:0], m_prof_t[p][20:16],
                m_prof_tol[p][29:0]));
        end
        if (cyc - last_commit >= MaxTolCycles) begin
          check(32'(max_tol) === model_max_tol(), $sformatf(
                "max_tol_o %0d, largest tolerance %0d", max_tol, model_max_tol()));
        end
      end
    end
  end

  // Data read back: counters within their latency, MAX_TOL once it follows
  function automatic void check_response(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                         input logic [3:0] strb, input bit e_err);
    if (wr || e_err) return;
    if (is_cnt(a)) begin
      check_counter(a, prdata);
    end else if (!(a == MAX_TOL && cyc - last_commit < MaxTolCycles)) begin
      check(prdata === exp_read(a), $sformatf(
            "read 0x%03h got 0x%08h expected 0x%08h", a, prdata, exp_read(a)));
    end
  endfunction

  function automatic kp_evt_t random_evt(input int density);
    kp_evt_t e = '0;
    if ($urandom_range(99) < density) begin
      e.pvd_out   = $urandom_range(1);
      e.colour    = kp_colour_e'($urandom_range(2));
      e.len       = ($urandom_range(9) == 0) ? KP_LEN_W'(KP_LEN_MAX) : KP_LEN_W'($urandom);
      e.drop_red  = $urandom_range(1);
      e.drop_pace = $urandom_range(1);
      e.shared    = $urandom_range(1);
      e.unmetered = $urandom_range(1);
      e.not_keyed = $urandom_range(1);
      e.in_stall  = $urandom_range(1);
      e.scrub_inv = 2'($urandom_range(3));
      e.time_step = $urandom_range(1);
      e.len_sat   = $urandom_range(1);
    end
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    $display("reset values");
    rd_is(ID, 32'h4B50_0101);
    rd_is(CTRL, 32'h0);
    rd_is(STATUS, 32'h0);
    rd_is(MAX_TOL, 32'h0);
    for (int c = 0; c < 16; c++) rd_is(class_addr(c), 32'h0);
    for (int p = 0; p < 16; p++) begin
      rd_is(prof_t_addr(p), 32'h0);
      rd_is(prof_tol_addr(p), 32'h0);
    end
    for (int c = 0; c < NumCnt; c++) begin
      rd_is(cnt_low(c), 32'h0);
      rd_is(cnt_high(c), 32'h0);
    end
  endtask

  task automatic test_status();
    $display("status");
    for (int v = 0; v < 4; v++) begin
      init_done = v[0];
      step_busy = v[1];
      step(2);
      rd_is(STATUS, 32'(v));
    end
    init_done = 1'b1;
    step_busy = 1'b0;
    step(2);
  endtask

  // An access whose setup phase is in reset is held with pready low, and one
  // whose access phase is the first cycle out of reset completes in it.
  task automatic test_held_access();
    $display("access held in reset");
    rst_n = 1'b0;
    step();
    paddr   = class_addr(5);
    pwrite  = 1'b1;
    pwdata  = 32'h0000_0ABC;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    repeat (4) begin
      #7;
      check(pready === 1'b0, "pready low while in reset");
      check(class_map[5] === '0, "write ignored in reset");
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && pslverr === 1'b0, "held write completes after reset");
    pend_wr   = 1'b1;
    pend_addr = class_addr(5);
    pend_data = 32'h0000_0ABC;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    rd_is(class_addr(5), 32'h0000_0ABC);

    rst_n   = 1'b0;
    paddr   = ID;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    step();
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && pslverr === 1'b0 && prdata === ID_VALUE, "first access after reset");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    rd_is(class_addr(5), 32'h0);
  endtask

  // E7: every class-map field at its own bit, reserved bits dropped. A profile
  // word has no bit that selects a mode, so every PROF_T and PROF_TOL bit
  // outside MAN, EXP and TOL is dropped.
  task automatic test_encodings();
    logic [31:0] v;
    $display("class-map and profile encodings");
    wr_is(CTRL, 32'hFFFF_FFFD, 1'b0);
    rd_is(CTRL, 32'h1);
    check(cfg.port_mode && !cfg.key_v6, "CTRL bit 0 is PORT_MODE");
    wr_is(CTRL, 32'h2, 1'b0);
    check(!cfg.port_mode && cfg.key_v6, "CTRL bit 1 is KEY_V6");
    for (int b = 0; b < 32; b++) begin
      wr_is(class_addr(b % 16), 32'(1) << b, 1'b0);
      rd_is(class_addr(b % 16), (b < 12) ? 32'(1) << b : 32'h0);
    end
    wr_is(class_addr(3), 32'h0000_0435, 1'b0);  // A on 5, B off on 1 as pacer, red marked
    check(class_map[3].a_prof == 4'd5 && class_map[3].a_en && class_map[3].b_prof == 4'd1
          && !class_map[3].b_en && class_map[3].b_pacer && !class_map[3].red_drop,
          "CLASS 0x0435 fields");
    wr_is(class_addr(4), 32'h0000_0BE0, 1'b0);  // A off, B on 15 as peak policer, red dropped
    check(class_map[4].a_prof == 4'd0 && !class_map[4].a_en && class_map[4].b_prof == 4'd15
          && class_map[4].b_en && !class_map[4].b_pacer && class_map[4].red_drop,
          "CLASS 0x0BE0 fields");
    for (int c = 0; c < 16; c++) begin
      v = $urandom;
      wr_is(class_addr(c), v, 1'b0);
    end
    for (int c = 0; c < 16; c++) rd(class_addr(c), v);

    wr_is(prof_t_addr(9), 32'hFFE0_0000, 1'b0);
    wr_is(prof_tol_addr(9), 32'hC000_0000, 1'b0);
    rd_is(prof_t_addr(9), 32'h0);
    rd_is(prof_tol_addr(9), 32'h0);
    check(profiles[9] === '0, "reserved profile bits change nothing");
    wr_is(prof_t_addr(9), 32'hFFFF_ABCD, 1'b0);  // MAN 0xABCD, EXP 31
    wr_is(prof_tol_addr(9), 32'h0000_0000, 1'b1);
    wr_is(prof_t_addr(9), 32'hFFE3_ABCD, 1'b0);  // EXP 3
    wr_is(prof_tol_addr(9), 32'hC123_4567, 1'b0);
    rd_is(prof_t_addr(9), 32'h0003_ABCD);
    rd_is(prof_tol_addr(9), 32'h0123_4567);
    check(profiles[9].man == 16'hABCD && profiles[9].exp == 5'd3 && profiles[9].tol == 30'h0123_4567,
          "profile fields");
  endtask

  task automatic test_pslverr();
    logic [11:0] bad[$];
    logic [31:0] v;
    $display("PSLVERR");
    bad = '{
        12'h010,
        12'h014,
        12'h03C,
        12'h180,
        12'h184,
        12'h1F8,
        12'h1FC,
        12'h200,
        12'h400,
        12'h800,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h041,
        12'h086,
        12'h0FD,
        12'h13E
    };
    foreach (bad[i]) begin
      rd(bad[i], v);
      wr(bad[i], 32'hFFFF_FFFF);
    end
    for (int i = 0; i < 200; i++) begin
      v = $urandom;
      if (!is_mapped(v[11:0])) begin
        rd(v[11:0], v);
        wr(v[11:0], $urandom);
      end
    end
    // Read-only registers
    wr_is(ID, 32'h0, 1'b1);
    wr_is(STATUS, 32'h3, 1'b1);
    wr_is(MAX_TOL, 32'h1, 1'b1);
    for (int c = 0; c < NumCnt; c++) begin
      wr_is(cnt_low(c), 32'h1, 1'b1, 4'(c % 15));
      wr_is(cnt_high(c), 32'h1, 1'b1, 4'(c % 15));
    end
    rd_is(ID, ID_VALUE);
    // Partial strobes on every writable register
    for (int s = 0; s < 15; s++) begin
      wr_is(CTRL, 32'h3, 1'b1, 4'(s));
      wr_is(class_addr(s), 32'hFFF, 1'b1, 4'(s));
      wr_is(prof_t_addr(s), t_word(1, 1), 1'b1, 4'(s));
      wr_is(prof_tol_addr(s), 32'h5, 1'b1, 4'(s));
    end
    // The shadow kept its value through the refused PROF_T writes
    for (int p = 0; p < 16; p++) begin
      wr(prof_tol_addr(p), 32'(p));
      rd_is(prof_t_addr(p), m_shadow_t[p]);
    end
  endtask

  // Range of PROF_TOL at its boundary. Bits below 2^24 of the sum are zero
  // whenever the sum can reach 2^56, so 2^56 - 2^24 is the largest accepted
  // sum in that region.
  task automatic write_pair(input int p, input int man, input int exp, input logic [31:0] tol,
                            input bit expect_err);
    logic [31:0] old_t;
    logic [31:0] old_tol;
    old_t   = m_prof_t[p];
    old_tol = m_prof_tol[p];
    wr_is(prof_t_addr(p), t_word(man, exp), 1'b0);
    wr_is(prof_tol_addr(p), tol, expect_err);
    if (expect_err) begin
      check(m_prof_t[p] == old_t && m_prof_tol[p] == old_tol, "refused pair unchanged");
      rd_is(prof_t_addr(p), old_t);
      rd_is(prof_tol_addr(p), old_tol);
    end else begin
      rd_is(prof_t_addr(p), t_word(man, exp));
      rd_is(prof_tol_addr(p), tol);
    end
  endtask

  localparam longint TolMax = (longint'(1) << KP_TOL_W) - 1;

  // Largest TOL that fits with a byte time, found by bisection on the range
  // rule, or -1 when the byte time alone breaks it
  function automatic longint largest_tol(input logic [31:0] t);
    longint low = 0;
    longint high = TolMax + 1;
    if (out_of_range(t, 0)) return -1;
    while (high - low > 1) begin
      longint mid = (low + high) / 2;
      if (out_of_range(t, 32'(mid))) high = mid;
      else low = mid;
    end
    return low;
  endfunction

  task automatic test_range();
    longint      room;
    logic [31:0] t;
    int          man;
    int          exp;
    $display("PROF_TOL range");
    // 16383 * 50000 * 2^26 + 1018367296 * 2^24 = 2^56 exactly
    write_pair(1, 50000, 26, 32'd1018367296, 1'b1);
    write_pair(1, 50000, 26, 32'd1018367295, 1'b0);
    // 16383 * 2048 * 2^31 = 2^56 - 2^42, so TOL 2^18 - 1 fits and 2^18 does not
    write_pair(2, 2048, 31, 32'd262143, 1'b0);
    write_pair(2, 2048, 31, 32'd262144, 1'b1);
    write_pair(2, 2049, 31, 32'd0, 1'b1);
    // E8 limits: 100 kb/s and 100 Gb/s with the largest tolerance, T and
    // tolerance at their extremes
    write_pair(3, 40000, 25, 32'h3FFF_FFFF, 1'b0);
    write_pair(4, 41943, 5, 32'h3FFF_FFFF, 1'b0);
    write_pair(5, 65535, 31, 32'd0, 1'b1);
    write_pair(5, 0, 31, 32'h3FFF_FFFF, 1'b0);
    write_pair(6, 65535, 0, 32'h3FFF_FFFF, 1'b0);
    write_pair(6, 65535, 24, 32'd0, 1'b0);
    write_pair(6, 65535, 26, 32'd0, 1'b0);
    write_pair(6, 65535, 26, 32'h3FFF_FFFF, 1'b1);
    write_pair(7, 65535, 27, 32'd0, 1'b1);
    // One byte time with the largest tolerance it allows and one above
    for (int i = 0; i < 300; i++) begin
      man = $urandom_range(65535);
      exp = $urandom_range(20, 31);
      if ($urandom_range(3) == 0) man = $urandom_range(40);
      room = largest_tol(t_word(man, exp));
      if (room < 0) begin
        write_pair(i % 16, man, exp, 0, 1'b1);
        continue;
      end
      write_pair(i % 16, man, exp, 32'(room), 1'b0);
      if (room < TolMax) write_pair(i % 16, man, exp, 32'(room + 1), 1'b1);
    end
    // Random pairs
    for (int i = 0; i < 300; i++) begin
      t = $urandom;
      wr(prof_t_addr(i % 16), t);
      wr(prof_tol_addr(i % 16), $urandom);
      wr(prof_tol_addr(i % 16), $urandom >> $urandom_range(31));
    end
  endtask

  int n_room_writes = 0;
  int n_room_refused = 0;

  // Every TOL around the room of one byte time, each written right behind its
  // own PROF_T. A room below the largest TOL is also checked through the
  // shadow, with a refused PROF_TOL at room + 1 and then one at the room after
  // another commit, and no PROF_T between them.
  task automatic room_case(input int p, input int man, input int exp);
    longint room;
    longint tols[$];
    longint candidates[5];
    room = largest_tol(t_word(man, exp));
    candidates = '{0, room - 1, room, room + 1, TolMax};
    foreach (candidates[i]) begin
      bit seen = 0;
      foreach (tols[j]) seen |= tols[j] == candidates[i];
      if (!seen && candidates[i] >= 0 && candidates[i] <= TolMax) tols.push_back(candidates[i]);
    end
    foreach (tols[i]) begin
      write_pair(p, man, exp, 32'(tols[i]), tols[i] > room);
      n_room_writes++;
      n_room_refused += int'(tols[i] > room);
    end

    if (room >= 0 && room < TolMax) begin
      write_pair(p, 1, 0, 32'd0, 1'b0);
      wr_is(prof_t_addr(p), t_word(man, exp), 1'b0);
      wr_is(prof_tol_addr(p), 32'(room + 1), 1'b1);
      rd_is(prof_t_addr(p), t_word(1, 0));
      rd_is(prof_tol_addr(p), 32'd0);
      wr_is(prof_tol_addr(p), 32'(room), 1'b0);
      rd_is(prof_t_addr(p), t_word(man, exp));
      rd_is(prof_tol_addr(p), 32'(room));
      n_room_writes += 3;
      n_room_refused++;
    end
  endtask

  // Mantissas around bit 14, where the span is split, at every exponent
  task automatic test_room_split();
    int     mantissas[12] = '{
        16'h0000, 16'h4000, 16'h8000, 16'hC000,
        16'h0001, 16'h4001, 16'h8001, 16'hC001,
        16'h3FFF, 16'h7FFF, 16'hBFFF, 16'hFFFF
    };
    int     n_cases = 0;
    longint top;
    longint low;
    $display("PROF_TOL room at the span split");
    foreach (mantissas[i]) begin
      for (int exp = 0; exp < 32; exp++) begin
        room_case(n_cases % 16, mantissas[i], exp);
        n_cases++;
      end
    end

    // At each exponent, the largest mantissa with any room and the one above
    // it, and the smallest mantissa whose room is below the largest TOL and
    // the one below it
    for (int exp = 0; exp < 32; exp++) begin
      top = ((longint'(1) << 56) - 1) / (longint'(16383) << exp);
      low = ((longint'(1) << 56) - (TolMax << 24) + (longint'(16383) << exp) - 1)
          / (longint'(16383) << exp);
      if (low > 65535) continue;
      for (longint man = low - 1; man <= low; man++) begin
        if (man < 0) continue;
        room_case(n_cases % 16, int'(man), exp);
        n_cases++;
      end
      for (longint man = top; man <= top + 1; man++) begin
        if (man > 65535) continue;
        room_case(n_cases % 16, int'(man), exp);
        n_cases++;
      end
    end
    $display("  %0d byte times, %0d PROF_TOL writes, %0d of them refused", n_cases, n_room_writes,
             n_room_refused);
  endtask

  // A PROF_T write changes nothing in effect until the PROF_TOL write, with
  // packets and counter events between the two words, and both parts take
  // effect at the same edge.
  task automatic test_shadow();
    kp_profile_t old_value;
    $display("profile shadow");
    write_pair(8, 1000, 10, 32'd5000, 1'b0);
    old_value = profiles[8];
    wr_is(prof_t_addr(8), t_word(777, 12), 1'b0);
    for (int i = 0; i < 20; i++) begin
      evt = random_evt(80);
      step();
      check(profiles[8] === old_value, "profile unchanged after PROF_T");
    end
    evt = '0;
    rd_is(prof_t_addr(8), t_word(1000, 10));
    rd_is(prof_tol_addr(8), 32'd5000);
    // Refused PROF_TOL keeps profile and shadow
    wr_is(prof_t_addr(8), t_word(65535, 30), 1'b0);
    wr_is(prof_tol_addr(8), 32'd1, 1'b1);
    check(profiles[8] === old_value, "profile unchanged after a refused PROF_TOL");
    // The shadow of another profile is its own
    wr_is(prof_t_addr(9), t_word(11, 11), 1'b0);
    wr_is(prof_tol_addr(8), 32'd0, 1'b1);
    wr_is(prof_t_addr(8), t_word(777, 12), 1'b0);
    fork
      wr_is(prof_tol_addr(8), 32'd6000, 1'b0);
      begin
        // Watch the commit edge: both parts change together
        for (int i = 0; i < 3; i++) begin
          #7;
          check(profiles[8] === old_value || (profiles[8].man == 16'd777 && profiles[8].exp == 5'd12
                                           && profiles[8].tol == 30'd6000), "profile torn");
          @(posedge clk);
          #1;
        end
      end
    join
    rd_is(prof_t_addr(8), t_word(777, 12));
    rd_is(prof_tol_addr(8), 32'd6000);
    // A second commit reuses the shadow
    wr_is(prof_tol_addr(8), 32'd7000, 1'b0);
    rd_is(prof_t_addr(8), t_word(777, 12));
    wr_is(prof_tol_addr(9), 32'd1, 1'b0);
    rd_is(prof_t_addr(9), t_word(11, 11));
  endtask

  // MAX_TOL after commits that raise and lower the largest tolerance
  task automatic test_max_tol();
    int wait_cycles;
    $display("MAX_TOL");
    for (int p = 0; p < 16; p++) write_pair(p, 100, 10, 32'(1000 * p), 1'b0);
    step(MaxTolCycles);
    rd_is(MAX_TOL, 32'd15000);
    for (int i = 0; i < 40; i++) begin
      int p = $urandom_range(15);
      logic [31:0] tol = (i % 3 == 0) ? 32'h3FFF_FFFF >> $urandom_range(29) : $urandom_range(20000);
      wr_is(prof_t_addr(p), t_word(1, 0), 1'b0);
      wr_is(prof_tol_addr(p), tol, 1'b0);
      wait_cycles = 0;
      while (32'(max_tol) !== model_max_tol() && wait_cycles < 40) begin
        step();
        wait_cycles++;
      end
      check(wait_cycles < MaxTolCycles, $sformatf("MAX_TOL followed after %0d cycles", wait_cycles));
      if ($urandom_range(1)) begin
        step(MaxTolCycles);
        rd_is(MAX_TOL, model_max_tol());
      end
    end
    // Commits back to back
    for (int i = 0; i < 32; i++) wr(prof_tol_addr(i % 16), $urandom_range(1 << 20));
    step(MaxTolCycles);
    rd_is(MAX_TOL, model_max_tol());
  endtask

  // Counters against the totals of the events, with reads in cycles that
  // increment the counter read
  task automatic test_counters();
    logic [31:0] v;
    $display("counters");
    for (int d = 1; d <= CntLatencyMax; d++) lat_ok[d] = 1;
    fork
      begin
        for (int i = 0; i < 3000; i++) begin
          evt = random_evt((i < 1500) ? 100 : 30);
          step();
        end
        evt = '0;
      end
      for (int i = 0; i < 900; i++) rd(CNT_BASE + 12'(4 * (i % (2 * NumCnt))), v);
    join
    step(6);
    for (int c = 0; c < NumCnt; c++) begin
      rd_is(cnt_low(c), settled_low(c));
      rd_is(cnt_high(c), settled_high(c));
    end
    // Single events, read in each cycle around their increment
    for (int offset = 0; offset < 6; offset++) begin
      kp_evt_t e = '0;
      e.time_step = 1'b1;
      e.scrub_inv = 2'd2;
      fork
        begin
          step(offset);
          evt = e;
          step();
          evt = '0;
        end
        begin
          rd(cnt_low(TIME_STEPS), v);
          rd(cnt_low(SCRUB_INV), v);
          rd(cnt_high(SCRUB_INV), v);
          rd(cnt_low(TIME_STEPS), v);
        end
      join
    end
    begin
      bit one = 0;
      for (int d = 1; d <= CntLatencyMax; d++) one |= lat_ok[d];
      check(one, "counters count with one fixed latency of at most four cycles");
    end
  endtask

  // A scrub visit flags the way and the shared pair it clears
  task automatic test_scrub_inv_flags();
    kp_evt_t e = '0;
    logic [31:0] old_value;
    $display("scrub invalidation flags");
    step(6);
    old_value = settled_low(SCRUB_INV);
    e.scrub_inv = 2'b11;
    evt = e;
    step();
    e.scrub_inv = 2'b10;
    evt = e;
    step();
    e.scrub_inv = 2'b01;
    evt = e;
    step();
    evt = '0;
    step(6);
    rd_is(cnt_low(SCRUB_INV), old_value + 32'd4);
  endtask

  // BYTES_GREEN passes 2^32 within 262,200 full-length green packets and
  // carries into its high word
  task automatic test_wrap();
    kp_evt_t e = '0;
    logic [63:0] old_value;
    $display("counter carry");
    step(6);
    wr_is(cnt_high(BYTES_GREEN), 32'h0, 1'b0);
    wr_is(cnt_low(BYTES_GREEN), 32'h0000_1000, 1'b0);
    old_value    = settled(BYTES_GREEN);
    e.pvd_out = 1'b1;
    e.colour  = KP_GREEN;
    e.len     = KP_LEN_W'(KP_LEN_MAX);
    evt       = e;
    step(262200);
    evt = '0;
    step(6);
    old_value = old_value + 64'(262200) * 16383;
    check(old_value[63:32] != 0, "BYTES_GREEN passes 2^32");
    rd_is(cnt_low(BYTES_GREEN), old_value[31:0]);
    rd_is(cnt_high(BYTES_GREEN), old_value[63:32]);
    rd_is(cnt_low(PKTS_GREEN), settled_low(PKTS_GREEN));
  endtask

  // Counter words: an increment carrying between the two reads of one count,
  // a preset near 2^64 wrapped by traffic, and accesses in every cycle
  // around an increment
  task automatic test_counter_words();
    kp_evt_t e = '0;
    logic [31:0] v;
    $display("counter words");
    step(6);
    wr_is(cnt_high(PKTS_GREEN), 32'h0000_0000, 1'b0);
    wr_is(cnt_low(PKTS_GREEN), 32'hFFFF_FFFF, 1'b0);
    rd_is(cnt_low(PKTS_GREEN), 32'hFFFF_FFFF);
    e.pvd_out = 1'b1;
    e.colour  = KP_GREEN;
    e.len     = KP_LEN_W'(64);
    evt       = e;
    step();
    evt = '0;
    step(6);
    rd_is(cnt_high(PKTS_GREEN), 32'h0000_0000);
    rd_is(cnt_low(PKTS_GREEN), 32'h0000_0000);
    rd_is(cnt_high(PKTS_GREEN), 32'h0000_0001);

    // 2^64 - 16 bytes, then three red frames of 16,383 bytes
    wr_is(cnt_high(BYTES_GREEN + 2), 32'hFFFF_FFFF, 1'b0);
    wr_is(cnt_low(BYTES_GREEN + 2), 32'hFFFF_FFF0, 1'b0);
    rd_is(cnt_low(BYTES_GREEN + 2), 32'hFFFF_FFF0);
    rd_is(cnt_high(BYTES_GREEN + 2), 32'hFFFF_FFFF);
    e.colour = KP_RED;
    e.len    = KP_LEN_W'(KP_LEN_MAX);
    evt      = e;
    step(3);
    evt = '0;
    step(6);
    rd_is(cnt_low(BYTES_GREEN + 2), 32'h0000_BFED);
    rd_is(cnt_high(BYTES_GREEN + 2), 32'h0000_0000);

    // Reads of a count whose low word has just carried, with the frame a
    // varying number of cycles ahead of the read
    for (int offset = 0; offset < 6; offset++) begin
      wr(cnt_high(BYTES_GREEN + 1), 32'h0000_0001);
      wr(cnt_low(BYTES_GREEN + 1), 32'hFFFF_FFF0);
      e.colour = KP_YELLOW;
      e.len    = KP_LEN_W'(100);
      fork
        begin
          evt = e;
          step();
          evt = '0;
        end
        begin
          step(offset);
          rd(cnt_low(BYTES_GREEN + 1), v);
          rd(cnt_high(BYTES_GREEN + 1), v);
        end
      join
      step(6);
      rd_is(cnt_low(BYTES_GREEN + 1), 32'h0000_0054);
      rd_is(cnt_high(BYTES_GREEN + 1), 32'h0000_0002);
    end

    // A preset and reads with one green frame landing in each cycle around them
    e.colour = KP_GREEN;
    e.len    = KP_LEN_W'(100);
    for (int offset = 0; offset < 10; offset++) begin
      fork
        begin
          step(offset);
          evt = e;
          step();
          evt = '0;
        end
        begin
          wr(cnt_high(BYTES_GREEN), 32'(offset));
          wr(cnt_low(BYTES_GREEN), 32'h1000 * offset);
          rd(cnt_low(BYTES_GREEN), v);
          rd(cnt_high(BYTES_GREEN), v);
        end
      join
      step(6);
      rd_is(cnt_low(BYTES_GREEN), settled_low(BYTES_GREEN));
      rd_is(cnt_high(BYTES_GREEN), settled_high(BYTES_GREEN));
    end
  endtask

  task automatic test_random(input int n);
    logic [31:0] v;
    logic [11:0] a;
    $display("random accesses");
    fork
      begin
        for (int i = 0; i < 4 * n; i++) begin
          evt = random_evt(20);
          step();
        end
        evt = '0;
      end
      for (int i = 0; i < n; i++) begin
        case ($urandom_range(7))
          0: a = CTRL;
          1: a = class_addr($urandom_range(15));
          2: a = prof_t_addr($urandom_range(15));
          3: a = prof_tol_addr($urandom_range(15));
          4: a = CNT_BASE + 12'(4 * $urandom_range(2 * NumCnt - 1));
          5: a = 12'($urandom);
          6: a = MAX_TOL;
          default: a = 12'($urandom_range(15) << 2);
        endcase
        v = ($urandom_range(1) != 0) ? $urandom : $urandom >> $urandom_range(31);
        if ($urandom_range(1) != 0) begin
          wr(a, v, ($urandom_range(7) == 0) ? 4'($urandom) : 4'hF);
        end else begin
          rd(a, v);
        end
      end
    join
  endtask

  task automatic test_reset_in_traffic();
    $display("reset in traffic");
    fork
      test_random(100);
      begin
        step(150);
        #2;
        rst_n = 1'b0;  // between edges
        #10;
        rst_n = 1'b1;
      end
    join
    evt = '0;
    init_done = 1'b0;
    step_busy = 1'b0;
    rst_n = 1'b0;
    step(2);
    rst_n = 1'b1;
    last_commit = cyc;
    test_reset_values();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int d = 1; d <= CntLatencyMax; d++) lat_ok[d] = 1;
    model_reset();
    step(3);
    rst_n = 1'b1;
    test_reset_values();
    test_status();
    test_held_access();
    test_encodings();
    test_pslverr();
    test_range();
    test_room_split();
    test_shadow();
    test_max_tol();
    test_counters();
    test_scrub_inv_flags();
    test_counter_words();
    test_random(600);
    test_wrap();
    test_reset_in_traffic();
    step(5);
    begin
      bit one = 0;
      for (int d = 1; d <= CntLatencyMax; d++) one |= lat_ok[d];
      check(one, "every counter read of the run fits one fixed latency");
    end
    $display("pol_regs: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "policer register file test failed");
    $finish;
  end

endmodule
