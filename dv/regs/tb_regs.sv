// Register file testbench with a model written from the register map.

module tb;
  import kt_pkg::*;

  // ---------------------------------------------------------------------------
  // MAP FROM THE SPECIFICATION
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] ENT_THR = 12'h008;
  localparam logic [11:0] TSCALE = 12'h00C;
  localparam logic [11:0] AGE_TIMEOUT = 12'h010;
  localparam logic [11:0] AGE_INTERVAL = 12'h014;
  localparam logic [11:0] CMD = 12'h018;
  localparam logic [11:0] STATUS = 12'h01C;
  localparam logic [11:0] OCCUPANCY = 12'h020;
  localparam logic [11:0] INFLIGHT = 12'h024;
  localparam logic [11:0] CNT_BASE = 12'h100;
  localparam logic [11:0] NODE_BASE = 12'h400;

  localparam int NumCnt = 19;  // RX_PKTS 0x100 to EXPORTS 0x190, low word then high word
  localparam int Nodes = 255;

  // Counter index, with its low word at 0x100 + 8 * index
  localparam int RX_PKTS = 0;
  localparam int RX_PORT0 = 1;
  localparam int RX_STALLS = 5;
  localparam int NOT_KEYED = 6;
  localparam int NO_L4 = 7;
  localparam int PARSE_ERR = 8;
  localparam int LATE_KEEP = 9;
  localparam int LEN_SAT = 10;
  localparam int HITS = 11;
  localparam int NEW_FLOWS = 12;
  localparam int EVICTED = 13;
  localparam int AGED = 14;
  localparam int FLUSHED = 15;
  localparam int ENT_LOW = 16;
  localparam int VERDICTS = 17;
  localparam int EXPORTS = 18;

  localparam logic [31:0] FLUSH = 32'h1;
  localparam logic [31:0] COMMIT = 32'h2;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  `include "apb_driver.svh"

  kt_cfg_t                      cfg;
  logic     [             31:0] age_timeout;
  logic     [             31:0] age_interval;
  logic                         flush;
  logic                         first_hold;
  logic                         flush_busy = 1'b0;
  logic                         init_done = 1'b0;
  logic     [     KT_OCC_W-1:0] occupancy = '0;
  logic                         parser_busy = 1'b0;
  logic                         meta_valid = 1'b0;
  logic                         pipe_idle = 1'b1;
  logic                         tree_done = 1'b0;
  logic                         tree_bank = 1'b0;
  kt_evt_t                      evt = '0;
  logic                         node_we;
  logic                         node_bank;
  logic     [KT_NODE_IDX_W-1:0] node_idx;
  kt_node_t                     node_wdata;
  logic                         node_rbank;
  logic     [KT_NODE_IDX_W-1:0] node_ridx;
  kt_node_t                     node_rdata;

  kt_regs u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .paddr_i       (paddr),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .cfg_o         (cfg),
      .age_timeout_o (age_timeout),
      .age_interval_o(age_interval),
      .flush_o       (flush),
      .first_hold_o  (first_hold),
      .flush_busy_i  (flush_busy),
      .init_done_i   (init_done),
      .occupancy_i   (occupancy),
      .parser_busy_i (parser_busy),
      .meta_valid_i  (meta_valid),
      .pipe_idle_i   (pipe_idle),
      .tree_done_i   (tree_done),
      .tree_bank_i   (tree_bank),
      .evt_i         (evt),
      .node_we_o     (node_we),
      .node_bank_o   (node_bank),
      .node_idx_o    (node_idx),
      .node_wdata_o  (node_wdata),
      .node_rbank_o  (node_rbank),
      .node_ridx_o   (node_ridx),
      .node_rdata_i  (node_rdata)
  );

  // TREE NODE STORE
  // Stands in for the tree's node arrays and its combinational read port
  kt_node_t tree_mem[2][256];

  always @(posedge clk) begin
    if (node_we) begin
      tree_mem[node_bank][node_idx] <= node_wdata;
    end
  end

  assign node_rdata = tree_mem[node_rbank][node_ridx];

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  logic [31:0] m_ctrl;
  logic [31:0] m_ent_thr;
  logic [31:0] m_tscale;
  logic [31:0] m_age_timeout;
  logic [31:0] m_age_interval;
  logic        m_active;
  logic [ 1:0] m_valid;
  int          m_inflight       [     2];
  logic [63:0] m_cnt            [NumCnt];
  logic [31:0] m_latch;  // high word of the last low-word read or high-word write
  bit          pend_latch;
  logic [31:0] pend_latch_value;
  kt_evt_t     m_evt_prev;  // counted one cycle after the event
  logic        m_busy_prev;  // the parser's busy flag counts from the next cycle
  logic        m_first_cycle;  // first cycle out of reset
  int          m_flushes;
  logic [31:0] m_node           [     2] [256];
  logic        m_node_known     [     2] [256];

  int          n_pass = 0;
  int          n_fail = 0;
  int          flush_pulses = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      $display("%0t ERROR %s", $time, what);
    end
  endfunction

  function automatic void model_reset();
    m_ctrl         = 32'h0000_0A80;
    m_ent_thr      = 32'h0;
    m_tscale       = 32'h0;
    m_age_timeout  = 32'hFFFF_FFFF;
    m_age_interval = 32'h0;
    m_active       = 1'b0;
    m_valid        = 2'b00;
    m_inflight[0]  = 0;
    m_inflight[1]  = 0;
    for (int c = 0; c < NumCnt; c++) m_cnt[c] = 64'h0;
    m_latch    = 32'h0;
    pend_latch = 1'b0;
    m_evt_prev    = '0;
    m_busy_prev   = 1'b0;
    m_first_cycle = 1'b1;
    pend_wr       = 1'b0;
  endfunction

  function automatic bit empty_idle();
    return (occupancy == 0) && !m_busy_prev && !meta_valid && pipe_idle;
  endfunction

  function automatic bit tscale_access();
    return psel && penable && pwrite && (paddr == TSCALE);
  endfunction

  function automatic bit shadow_busy();
    return m_inflight[!m_active] != 0;
  endfunction

  function automatic bit is_node(input logic [11:0] a);
    return (a >= NODE_BASE) && (int'(a) < int'(NODE_BASE) + 4 * Nodes) && (a[1:0] == 0);
  endfunction

  function automatic bit is_cnt(input logic [11:0] a);
    return (a >= CNT_BASE) && (int'(a) < int'(CNT_BASE) + 8 * NumCnt) && (a[1:0] == 0);
  endfunction

  function automatic bit is_cnt_high(input logic [11:0] a);
    return is_cnt(a) && a[2];
  endfunction

  function automatic int node_of(input logic [11:0] a);
    return int'(a[9:2]);
  endfunction

  function automatic int cnt_of(input logic [11:0] a);
    return int'(a[7:3]);
  endfunction

  function automatic logic [11:0] cnt_low(input int c);
    return CNT_BASE + 12'(8 * c);
  endfunction

  function automatic logic [11:0] cnt_high(input int c);
    return CNT_BASE + 12'(8 * c + 4);
  endfunction

  function automatic bit is_reg(input logic [11:0] a);
    return (a <= INFLIGHT) && (a[1:0] == 0);
  endfunction

  function automatic bit is_ro(input logic [11:0] a);
    return (a == ID) || (a == STATUS) || (a == OCCUPANCY) || (a == INFLIGHT);
  endfunction

  // PSLVERR rules of the register map
  function automatic bit exp_err(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                 input logic [3:0] strb);
    if (!(is_reg(a) || is_cnt(a) || is_node(a))) return 1;
    if (!wr) return 0;
    if (is_ro(a) || strb != 4'hF) return 1;
    case (a)
      CTRL: begin
        if (d[3:2] == 3) return 1;
        if (d[7:4] < 4 || d[7:4] > 8) return 1;
        if (d[11:8] < 8 || d[11:8] > 12) return 1;
      end
      TSCALE: begin
        if (d[4:0] > 20) return 1;
        if (d[4:0] != m_tscale[4:0] && !empty_idle()) return 1;
      end
      CMD: begin
        if (d[0] && flush_busy) return 1;
        if (d[1] && shadow_busy()) return 1;
      end
      default: ;
    endcase
    if (is_node(a) && shadow_busy()) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] exp_status();
    logic [31:0] s = '0;
    s[0] = init_done;
    s[1] = flush_busy;
    s[2] = m_active;
    s[3] = m_valid[0];
    s[4] = m_valid[1];
    s[5] = shadow_busy();
    s[6] = empty_idle();
    return s;
  endfunction

  function automatic logic [31:0] exp_read(input logic [11:0] a);
    if (is_cnt_high(a)) return m_latch;
    if (is_cnt(a)) return m_cnt[cnt_of(a)][31:0];
    if (is_node(a)) return m_node[!m_active][node_of(a)];
    case (a)
      ID:           return 32'h4B54_0100;
      CTRL:         return m_ctrl;
      ENT_THR:      return m_ent_thr;
      TSCALE:       return m_tscale;
      AGE_TIMEOUT:  return m_age_timeout;
      AGE_INTERVAL: return m_age_interval;
      CMD:          return 32'h0;
      STATUS:       return exp_status();
      OCCUPANCY:    return 32'(occupancy);
      INFLIGHT:     return {16'h0, 8'(m_inflight[1]), 8'(m_inflight[0])};
      default:      return 32'hx;
    endcase
  endfunction

  // A low-word write stores the latch above the written word, after any
  // increment of the same edge, so the write wins
  function automatic void model_write(input logic [11:0] a, input logic [31:0] d);
    if (is_cnt_high(a)) m_latch = d;
    else if (is_cnt(a)) m_cnt[cnt_of(a)] = {m_latch, d};
    if (is_node(a)) begin
      m_node[!m_active][node_of(a)]       = d & 32'h800F_FFFF;
      m_node_known[!m_active][node_of(a)] = 1'b1;
    end
    case (a)
      CTRL:         m_ctrl = d & 32'h0000_0FFF;
      ENT_THR:      m_ent_thr = d & 32'h0000_FFFF;
      TSCALE:       m_tscale = d & 32'h0000_001F;
      AGE_TIMEOUT:  m_age_timeout = d;
      AGE_INTERVAL: m_age_interval = d;
      CMD: begin
        if (d[0]) m_flushes++;
        if (d[1]) begin
          m_active          = !m_active;
          m_valid[m_active] = 1'b1;
        end
      end
      default:      ;
    endcase
  endfunction

  function automatic void count(input kt_evt_t e);
    if (e.rx_pkt) begin
      m_cnt[RX_PKTS]++;
      m_cnt[RX_PORT0+int'(e.rx_port)]++;
    end
    if (e.rx_stall) m_cnt[RX_STALLS]++;
    if (e.not_keyed) m_cnt[NOT_KEYED]++;
    if (e.no_l4) m_cnt[NO_L4]++;
    if (e.parse_err) m_cnt[PARSE_ERR]++;
    if (e.late_keep) m_cnt[LATE_KEEP]++;
    if (e.len_sat) m_cnt[LEN_SAT]++;
    if (e.hit) m_cnt[HITS]++;
    if (e.new_flow) m_cnt[NEW_FLOWS]++;
    if (e.evicted) m_cnt[EVICTED]++;
    if (e.aged) m_cnt[AGED]++;
    if (e.flushed) m_cnt[FLUSHED]++;
    if (e.ent_low) m_cnt[ENT_LOW]++;
    if (e.vrd_out) m_cnt[VERDICTS]++;
    if (e.exp_out) m_cnt[EXPORTS]++;
  endfunction

  // Model state changes at the same edges as the design
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (evt.rx_pkt) m_inflight[m_active]++;
      if (tree_done) m_inflight[tree_bank]--;
      count(m_evt_prev);
      m_evt_prev    = evt;
      m_busy_prev   = parser_busy;
      m_first_cycle = 1'b0;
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

  // ---------------------------------------------------------------------------
  // EVERY-CYCLE CHECKS
  // ---------------------------------------------------------------------------
  // Inputs change 1 ns after the edge and outputs are sampled 2 ns before it
  logic flush_prev = 1'b0;

  initial begin
    forever begin
      @(posedge clk);
      #8;
      if (!rst_n) begin
        check(!pready, "pready high in reset");
        check(!flush, "flush pulse in reset");
      end else begin
        if (psel && penable) check(pready === 1'b1, "pready low in an access phase out of reset");
        check(cfg.port_mode === m_ctrl[0], "cfg port_mode");
        check(cfg.key_v6 === m_ctrl[1], "cfg key_v6");
        check(cfg.ent_m === m_ctrl[3:2], "cfg ent_m");
        check(cfg.ent_n === m_ctrl[7:4], "cfg ent_n");
        check(cfg.wexp === m_ctrl[11:8], "cfg wexp");
        check(cfg.ent_thr === m_ent_thr[15:0], "cfg ent_thr");
        check(cfg.tscale === m_tscale[4:0], "cfg tscale");
        check(cfg.bank === m_active, "cfg bank");
        check(cfg.bank_valid === m_valid[m_active], "cfg bank_valid");
        check(age_timeout === m_age_timeout, "age_timeout");
        check(age_interval === m_age_interval, "age_interval");
        check(!(flush && flush_prev), "flush longer than one cycle");
        check(first_hold === (m_first_cycle || tscale_access()), $sformatf(
              "first beat hold %b in %s", first_hold, m_first_cycle ? "the first cycle out of reset"
              : tscale_access() ? "a TSCALE access phase" : "a cycle without a TSCALE access"));
        if (node_we) check(psel && penable && pwrite, "node write outside a write access");
        if (flush) flush_pulses++;
      end
      flush_prev = flush;
    end
  end

  // Data read back, and the node ports, as the model has them
  function automatic void check_response(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                         input logic [3:0] strb, input bit e_err);
    logic [31:0] e_rd;
    e_rd = exp_read(a);
    if (!wr && !e_err && !(is_node(a) && !m_node_known[!m_active][node_of(a)])) begin
      check(prdata === e_rd, $sformatf("read 0x%03h got 0x%08h expected 0x%08h", a, prdata, e_rd));
    end
    if (is_node(a)) begin
      check(node_rbank === !m_active && node_ridx === 8'((a - NODE_BASE) >> 2), "node read port");
    end
    check(node_we === (wr && !e_err && is_node(a)), $sformatf("node_we for 0x%03h", a));
    if (!wr && is_cnt(a) && !is_cnt_high(a)) begin
      pend_latch       = 1'b1;
      pend_latch_value = m_cnt[cnt_of(a)][63:32];
    end
    if (node_we) begin
      check(node_bank === !m_active, "node write bank is the shadow bank");
      check(node_idx === 8'((a - NODE_BASE) >> 2), "node write index");
      check(node_wdata.leaf === d[31] && node_wdata.fsel === d[19:16] && node_wdata.thr === d[15:0],
            "node write data");
    end
  endfunction

  task automatic rd_err(input logic [11:0] a);
    logic [31:0] data;
    bit err;
    apb(a, 1'b0, '0, 4'h0, data, err);
    check(err, $sformatf("read 0x%03h not refused", a));
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  task automatic pulse_evt(input kt_evt_t e, input int n = 1);
    evt = e;
    step(n);
    evt = '0;
  endtask

  task automatic packets(input int n, input logic [1:0] port = 2'd0);
    kt_evt_t e = '0;
    e.rx_pkt  = 1'b1;
    e.rx_port = port;
    pulse_evt(e, n);
  endtask

  task automatic tree_out(input logic bank, input int n = 1);
    tree_done = 1'b1;
    tree_bank = bank;
    step(n);
    tree_done = 1'b0;
  endtask

  task automatic expect_flush_pulses(input int n);
    step(3);
    check(flush_pulses == n, $sformatf("%0d flush pulses, expected %0d", flush_pulses, n));
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    $display("reset values");
    rd_is(ID, 32'h4B54_0100);
    rd_is(CTRL, 32'h0000_0A80);
    rd_is(ENT_THR, 32'h0);
    rd_is(TSCALE, 32'h0);
    rd_is(AGE_TIMEOUT, 32'hFFFF_FFFF);
    rd_is(AGE_INTERVAL, 32'h0);
    rd_is(CMD, 32'h0);
    rd_is(STATUS, 32'h0000_0040);  // idle, sweep running, no bank valid
    rd_is(OCCUPANCY, 32'h0);
    rd_is(INFLIGHT, 32'h0);
    for (int c = 0; c < NumCnt; c++) begin
      rd_is(cnt_low(c), 32'h0);
      rd_is(cnt_high(c), 32'h0);
    end
    init_done = 1'b1;
    step();
    rd_is(STATUS, 32'h0000_0041);
    check(cfg.ent_n == 4'd8 && cfg.wexp == 4'd10 && cfg.ent_m == ENT_M_64 && !cfg.bank_valid,
          "cfg reset values");
  endtask

  task automatic test_held_access();
    $display("access held in reset");
    rst_n = 1'b0;
    step();
    paddr   = CTRL;
    pwrite  = 1'b1;
    pwdata  = 32'h0000_0955;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    repeat (4) begin
      #7;
      check(pready === 1'b0, "pready low while in reset");
      check(cfg.ent_n == 4'd8, "write ignored in reset");
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && pslverr === 1'b0, "held write completes after reset");
    pend_wr   = 1'b1;
    pend_addr = CTRL;
    pend_data = 32'h0000_0955;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    rd_is(CTRL, 32'h0000_0955);
    check(cfg.port_mode && cfg.ent_m == ENT_M_128 && cfg.ent_n == 4'd5 && cfg.wexp == 4'd9,
          "cfg after held write");

    // Read whose access phase is the first cycle out of reset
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
    check(pready === 1'b1 && pslverr === 1'b0 && prdata === 32'h4B54_0100,
          "first access after reset");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    rd_is(CTRL, 32'h0000_0A80);

    // TSCALE write whose access phase is the first cycle out of reset
    rst_n   = 1'b0;
    paddr   = TSCALE;
    pwrite  = 1'b1;
    pwdata  = 32'd9;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    step();
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && pslverr === 1'b0 && first_hold === 1'b1,
          "TSCALE write held in reset completes with first beats held");
    pend_wr   = 1'b1;
    pend_addr = TSCALE;
    pend_data = 32'd9;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    check(first_hold === 1'b0, "first beats held after the TSCALE write");
    rd_is(TSCALE, 32'd9);
    wr_is(TSCALE, 32'd0, 1'b0);
  endtask

  task automatic test_read_write();
    logic [31:0] v;
    $display("write and read back");
    wr_is(CTRL, 32'hFFFF_FC6B, 1'b0);  // reserved bits set
    rd_is(CTRL, 32'h0000_0C6B);
    for (int m = 0; m < 3; m++) begin
      for (int n = 4; n <= 8; n++) begin
        for (int k = 8; k <= 12; k++) begin
          v = {$urandom} & 32'hFFFF_F003;
          v[3:2] = 2'(m);
          v[7:4] = 4'(n);
          v[11:8] = 4'(k);
          wr_is(CTRL, v, 1'b0);
        end
      end
    end
    rd_is(CTRL, v & 32'hFFF);
    wr_is(ENT_THR, 32'hFFFF_ABCD, 1'b0);
    rd_is(ENT_THR, 32'h0000_ABCD);
    for (int s = 0; s <= 20; s++) wr_is(TSCALE, 32'(s), 1'b0);
    rd_is(TSCALE, 32'd20);
    wr_is(TSCALE, 32'hFFFF_FFE5, 1'b0);  // reserved bits ignored, s = 5
    rd_is(TSCALE, 32'd5);
    wr_is(AGE_TIMEOUT, 32'h1234_5678, 1'b0);
    rd_is(AGE_TIMEOUT, 32'h1234_5678);
    wr_is(AGE_INTERVAL, 32'hDEAD_BEEF, 1'b0);
    rd_is(AGE_INTERVAL, 32'hDEAD_BEEF);
    wr_is(CMD, 32'h0, 1'b0);
    rd_is(CMD, 32'h0);
    for (int i = 0; i < 20; i++) begin
      wr(AGE_TIMEOUT, $urandom);
      wr(AGE_INTERVAL, $urandom);
      wr(ENT_THR, $urandom);
      rd(AGE_TIMEOUT, v);
      rd(AGE_INTERVAL, v);
      rd(ENT_THR, v);
    end
  endtask

  task automatic test_pslverr();
    logic [11:0] unmapped [$];
    logic [11:0] read_only[$];
    logic [31:0] ctrl_now;
    int          flushes;
    int          bad_ent_n[5] = '{0, 1, 3, 9, 15};
    int          bad_wexp [4] = '{0, 7, 13, 15};
    $display("PSLVERR");

    // Unmapped and unaligned
    unmapped = '{
        12'h028,
        12'h02C,
        12'h0FC,
        12'h198,
        12'h19C,
        12'h1FC,
        12'h200,
        12'h3FC,
        12'h7FC,
        12'h800,
        12'hBF8,
        12'hFFC,
        12'h006,
        12'h101,
        12'h402,
        12'h7FD
    };
    foreach (unmapped[i]) begin
      rd_err(unmapped[i]);
      wr_is(unmapped[i], 32'h0, 1'b1);
    end

    // Read-only registers
    read_only = '{ID, STATUS, OCCUPANCY, INFLIGHT};
    foreach (read_only[i]) wr_is(read_only[i], 32'hFFFF_FFFF, 1'b1);
    rd_is(ID, 32'h4B54_0100);

    // Partial strobes
    wr_is(CTRL, 32'h0000_0A80, 1'b0);
    wr_is(CTRL, 32'h0000_0955, 1'b1, 4'h7);
    wr_is(CTRL, 32'h0000_0955, 1'b1, 4'h1);
    wr_is(CTRL, 32'h0000_0955, 1'b1, 4'h0);
    wr_is(ENT_THR, 32'h0000_5555, 1'b1, 4'h3);
    wr_is(AGE_TIMEOUT, 32'h0, 1'b1, 4'hE);
    wr_is(cnt_low(HITS), 32'h0, 1'b1, 4'h7);
    wr_is(cnt_high(EXPORTS), 32'h0, 1'b1, 4'h8);
    wr_is(TSCALE, 32'h3, 1'b1, 4'h1);
    flushes = flush_pulses;
    wr_is(CMD, FLUSH, 1'b1, 4'h1);
    expect_flush_pulses(flushes);
    wr_is(NODE_BASE, 32'h8000_0001, 1'b1, 4'hB);
    rd_is(CTRL, 32'h0000_0A80);
    rd_is(TSCALE, 32'h5);

    // CTRL out of range
    wr_is(CTRL, 32'h0000_0A8C, 1'b1);  // ENT_M 3
    foreach (bad_ent_n[i]) wr_is(CTRL, 32'h0000_0A00 | (32'(bad_ent_n[i]) << 4), 1'b1);
    foreach (bad_wexp[i]) wr_is(CTRL, 32'h0000_0080 | (32'(bad_wexp[i]) << 8), 1'b1);
    wr_is(CTRL, 32'h0000_0C44, 1'b0);  // ENT_N 4, WEXP 12 at the edges of range
    wr_is(CTRL, 32'h0000_0880, 1'b0);  // ENT_N 8, WEXP 8
    rd_is(CTRL, 32'h0000_0880);
    ctrl_now = 32'h0000_0880;

    // TSCALE range
    wr_is(TSCALE, 32'd21, 1'b1);
    wr_is(TSCALE, 32'd31, 1'b1);
    rd_is(TSCALE, 32'd5);

    // Flush while a flush runs
    flushes = flush_pulses;
    wr_is(CMD, FLUSH, 1'b0);
    expect_flush_pulses(flushes + 1);
    flush_busy = 1'b1;
    rd_is(STATUS, 32'h0000_0043);
    wr_is(CMD, FLUSH, 1'b1);
    wr_is(CMD, FLUSH | COMMIT, 1'b1);  // neither action happens
    expect_flush_pulses(flushes + 1);
    rd_is(STATUS, 32'h0000_0043);
    flush_busy = 1'b0;
    step();
    wr_is(CMD, 32'hFFFF_FFFC, 1'b0);  // reserved bits only
    expect_flush_pulses(flushes + 1);
    rd_is(CTRL, ctrl_now);
  endtask

  task automatic test_tscale_rule();
    $display("TSCALE change rule");
    wr_is(TSCALE, 32'd7, 1'b0);
    for (int cond = 0; cond < 4; cond++) begin
      occupancy   = (cond == 0) ? 14'd1 : 14'd0;
      parser_busy = (cond == 1);
      meta_valid  = (cond == 2);
      pipe_idle   = (cond != 3);
      step();
      check(!empty_idle(), "condition set");
      wr_is(TSCALE, 32'd8, 1'b1);
      wr_is(TSCALE, 32'd7, 1'b0);  // current value is accepted
      wr_is(TSCALE, 32'd21, 1'b1);
      rd_is(TSCALE, 32'd7);
      rd_is(STATUS, 32'h0000_0001);
    end
    occupancy   = 14'd8192;
    pipe_idle   = 1'b1;
    meta_valid  = 1'b0;
    parser_busy = 1'b0;
    step();
    rd_is(OCCUPANCY, 32'd8192);
    wr_is(TSCALE, 32'd0, 1'b1);
    occupancy = 14'd0;
    step();
    rd_is(STATUS, 32'h0000_0041);
    wr_is(TSCALE, 32'd0, 1'b0);
    rd_is(TSCALE, 32'd0);
  endtask

  // The testbench stands in for the parser: a first beat offered while
  // first_hold is high waits, and the parser is busy from its acceptance on.
  int         beat_waits;
  logic [4:0] beat_scale;
  logic       beat_bank;

  task automatic first_beat(input int delay);
    step(delay);
    beat_waits = 0;
    while (first_hold !== 1'b0) begin
      beat_waits++;
      step();
    end
    evt.rx_pkt  = 1'b1;
    parser_busy = 1'b1;
    beat_scale  = cfg.tscale;
    beat_bank   = cfg.bank;
    step();
    evt.rx_pkt = 1'b0;
  endtask

  // Phase 0 offers the first beat in the setup phase, phase 1 in the access phase
  task automatic tscale_meets_first_beat(input logic [31:0] value, input int phase,
                                         input bit expect_err, input logic [4:0] expect_scale);
    logic [31:0] data;
    bit          err;
    fork
      apb(TSCALE, 1'b1, value, 4'hF, data, err);
      first_beat(phase);
    join
    check(err == expect_err, $sformatf(
          "TSCALE %0d with a first beat in phase %0d: pslverr %0b, stated %0b", value, phase, err,
          expect_err));
    check(beat_waits == phase, $sformatf(
          "first beat offered in phase %0d waited %0d cycles", phase, beat_waits));
    check(beat_scale === expect_scale, $sformatf(
          "first beat offered in phase %0d took scale %0d, stated %0d", phase, beat_scale,
          expect_scale));

    // The packet leaves the parser, then the tree
    step(2);
    parser_busy = 1'b0;
    step(2);
    tree_out(beat_bank);
  endtask

  task automatic test_tscale_first_beat();
    logic [31:0] data;
    bit          err;
    $display("TSCALE write and first beats");
    rd_is(TSCALE, 32'd0);
    tscale_meets_first_beat(32'd6, 0, 1'b1, 5'd0);  // in the parser at the access phase
    rd_is(TSCALE, 32'd0);
    tscale_meets_first_beat(32'd6, 1, 1'b0, 5'd6);  // held, then takes the new scale
    rd_is(TSCALE, 32'd6);
    tscale_meets_first_beat(32'd6, 0, 1'b0, 5'd6);  // the current value is accepted
    tscale_meets_first_beat(32'd21, 1, 1'b1, 5'd6);  // held even when refused
    occupancy = 14'd1;
    step();
    tscale_meets_first_beat(32'd4, 1, 1'b1, 5'd6);
    occupancy = 14'd0;
    step();
    wr_is(TSCALE, 32'd6, 1'b1, 4'h7);  // and with partial strobes
    rd_is(TSCALE, 32'd6);

    // A first beat counts for IDLE from the cycle after its acceptance
    rd_is(STATUS, 32'h0000_0041);
    paddr  = STATUS;
    pwrite = 1'b0;
    pstrb  = 4'h0;
    psel   = 1'b1;
    step();
    penable     = 1'b1;
    evt.rx_pkt  = 1'b1;
    parser_busy = 1'b1;
    #7;
    check(!pslverr && prdata === 32'h0000_0041, $sformatf(
          "STATUS 0x%08h in the cycle of a first beat, stated 0x00000041", prdata));
    step();
    evt.rx_pkt = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    rd_is(STATUS, 32'h0000_0001);
    apb(TSCALE, 1'b1, 32'd0, 4'hF, data, err);
    check(err, "TSCALE change with the packet in the parser");
    parser_busy = 1'b0;
    step();
    tree_out(1'b0);
    rd_is(STATUS, 32'h0000_0041);
    wr_is(TSCALE, 32'd0, 1'b0);
  endtask

  task automatic test_banks();
    logic [31:0] data;
    bit err;
    int flushes;
    $display("program banks");
    // After reset: bank 0 active, neither valid, shadow is bank 1
    rd_is(STATUS, 32'h0000_0041);
    wr_is(NODE_BASE + 12'h000, 32'h0003_1000, 1'b0);
    wr_is(NODE_BASE + 12'h004, 32'h8000_0025, 1'b0);
    rd_is(NODE_BASE + 12'h000, 32'h0003_1000);
    rd_is(NODE_BASE + 12'h004, 32'h8000_0025);
    wr_is(CMD, COMMIT, 1'b0);
    rd_is(STATUS, 32'h0000_0055);  // bank 1 active and valid
    check(cfg.bank && cfg.bank_valid, "cfg after first commit");

    // Bank 0 is now the shadow and starts with unknown contents
    wr_is(NODE_BASE + 12'h000, 32'h7FF0_FFFF, 1'b0);
    rd_is(NODE_BASE + 12'h000, 32'h0000_FFFF);

    // Packets on bank 1 do not block the shadow bank
    packets(3);
    rd_is(INFLIGHT, 32'h0000_0300);
    wr_is(NODE_BASE + 12'h3F8, 32'h8000_0033, 1'b0);
    rd_is(NODE_BASE + 12'h3F8, 32'h8000_0033);
    wr_is(CMD, COMMIT, 1'b0);  // bank 0 active, bank 1 shadow with 3 in flight
    rd_is(STATUS, 32'h0000_0079);
    check(!cfg.bank && cfg.bank_valid, "cfg after second commit");

    wr_is(CMD, COMMIT, 1'b1);
    wr_is(NODE_BASE + 12'h008, 32'h0, 1'b1);
    rd_is(NODE_BASE + 12'h004, 32'h8000_0025);  // reads are allowed while busy
    rd_is(STATUS, 32'h0000_0079);

    // Two leave the tree, one arrives on bank 0 in the same cycle
    evt.rx_pkt = 1'b1;
    tree_out(1'b1);
    evt.rx_pkt = 1'b0;
    tree_out(1'b1);
    rd_is(INFLIGHT, 32'h0000_0101);
    wr_is(CMD, COMMIT, 1'b1);
    tree_out(1'b1);
    rd_is(INFLIGHT, 32'h0000_0001);
    rd_is(STATUS, 32'h0000_0059);

    // Same bank in and out in one cycle keeps the count
    evt.rx_pkt = 1'b1;
    tree_out(1'b0, 3);
    evt.rx_pkt = 1'b0;
    rd_is(INFLIGHT, 32'h0000_0001);

    // Commit meets a first beat: the packet counts on the old bank (0),
    // which becomes the busy shadow
    paddr   = CMD;
    pwrite  = 1'b1;
    pwdata  = COMMIT;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable    = 1'b1;
    evt.rx_pkt = 1'b1;
    #7;
    check(pslverr === 1'b0 && cfg.bank === 1'b0, "commit with a first beat");
    pend_wr   = 1'b1;
    pend_addr = CMD;
    pend_data = COMMIT;
    step();
    evt.rx_pkt = 1'b0;
    psel       = 1'b0;
    penable    = 1'b0;
    rd_is(INFLIGHT, 32'h0000_0002);
    rd_is(STATUS, 32'h0000_007D);  // bank 1 active, both valid, shadow busy
    flushes = flush_pulses;
    wr_is(CMD, COMMIT, 1'b1);
    wr_is(CMD, FLUSH | COMMIT, 1'b1);  // no flush either
    expect_flush_pulses(flushes);
    tree_out(1'b0, 2);
    rd_is(STATUS, 32'h0000_005D);
    apb(CMD, 1'b1, COMMIT, 4'hF, data, err);
    check(!err, "commit once the shadow drained");
    rd_is(STATUS, 32'h0000_0059);
  endtask

  task automatic test_node_window();
    logic [31:0] v[Nodes];
    $display("node window");
    for (int i = 0; i < Nodes; i++) begin
      v[i] = $urandom;
      wr_is(NODE_BASE + 12'(4 * i), v[i], 1'b0);
    end
    for (int i = 0; i < Nodes; i++) begin
      rd_is(NODE_BASE + 12'(4 * i), v[i] & 32'h800F_FFFF);
    end
    rd_err(12'h7FC);
    wr_is(12'h7FC, 32'h0, 1'b1);
  endtask

  task automatic test_counters();
    kt_evt_t e;
    $display("counters");
    // Start from zero counts and an idle tree
    reset_block();
    // One event kind at a time, each a different number of times
    for (int c = RX_STALLS; c < NumCnt; c++) begin
      e = '0;
      case (c)
        RX_STALLS: e.rx_stall = 1'b1;
        NOT_KEYED: e.not_keyed = 1'b1;
        NO_L4:     e.no_l4 = 1'b1;
        PARSE_ERR: e.parse_err = 1'b1;
        LATE_KEEP: e.late_keep = 1'b1;
        LEN_SAT:   e.len_sat = 1'b1;
        HITS:      e.hit = 1'b1;
        NEW_FLOWS: e.new_flow = 1'b1;
        EVICTED:   e.evicted = 1'b1;
        AGED:      e.aged = 1'b1;
        FLUSHED:   e.flushed = 1'b1;
        ENT_LOW:   e.ent_low = 1'b1;
        VERDICTS:  e.vrd_out = 1'b1;
        EXPORTS:   e.exp_out = 1'b1;
        default:   ;
      endcase
      pulse_evt(e, c);
      rd_is(cnt_low(c), 32'(c));
      rd_is(cnt_high(c), 32'h0);
    end
    for (int p = 0; p < 4; p++) packets(p + 1, 2'(p));
    rd_is(cnt_low(RX_PKTS), 32'd10);
    for (int p = 0; p < 4; p++) rd_is(cnt_low(RX_PORT0 + p), 32'(p + 1));
    tree_out(cfg.bank, 10);

    // A low-word read in the cycle of an increment returns the old count,
    // and the latch takes the high word of that same count
    e      = '0;
    e.hit  = 1'b1;
    evt    = e;
    paddr  = cnt_low(HITS);
    pwrite = 1'b0;
    pstrb  = 4'h0;
    psel   = 1'b1;
    step();  // setup phase, its hit lands at the end of the access phase
    penable = 1'b1;
    #7;
    check(prdata === 32'd11, $sformatf("HITS read during increment 0x%08h, stated 11", prdata));
    pend_latch       = 1'b1;
    pend_latch_value = m_cnt[HITS][63:32];
    step();
    psel    = 1'b0;
    penable = 1'b0;
    evt     = '0;
    rd_is(cnt_high(HITS), 32'd0);
    rd_is(cnt_low(HITS), 32'd13);

    // An increment carries into the high word between the two reads of one
    // count, and the high word read is the one latched with the low word
    e     = '0;
    e.hit = 1'b1;
    wr_is(cnt_high(HITS), 32'h0000_0000, 1'b0);
    wr_is(cnt_low(HITS), 32'hFFFF_FFFF, 1'b0);
    rd_is(cnt_low(HITS), 32'hFFFF_FFFF);
    pulse_evt(e, 1);
    step(2);
    rd_is(cnt_high(HITS), 32'h0000_0000);
    rd_is(cnt_low(HITS), 32'h0000_0000);
    rd_is(cnt_high(HITS), 32'h0000_0001);

    // A low-word read in the cycle right after an increment carried out of
    // the low word returns the new count, high word included
    wr_is(cnt_high(HITS), 32'h0000_0004, 1'b0);
    wr_is(cnt_low(HITS), 32'hFFFF_FFFF, 1'b0);
    fork
      pulse_evt(e, 1);  // counted at the end of the read's setup phase
      begin
        step();
        rd_is(cnt_low(HITS), 32'h0000_0000);
      end
    join
    rd_is(cnt_high(HITS), 32'h0000_0005);

    // Preset near 2^64 and wrapped by traffic
    e         = '0;
    e.vrd_out = 1'b1;
    wr_is(cnt_high(VERDICTS), 32'hFFFF_FFFF, 1'b0);
    wr_is(cnt_low(VERDICTS), 32'hFFFF_FFFE, 1'b0);
    rd_is(cnt_low(VERDICTS), 32'hFFFF_FFFE);
    rd_is(cnt_high(VERDICTS), 32'hFFFF_FFFF);
    pulse_evt(e, 3);
    rd_is(cnt_low(VERDICTS), 32'h0000_0001);
    rd_is(cnt_high(VERDICTS), 32'h0000_0000);

    // A low-word write in the cycle of an increment wins, and that
    // increment is lost
    e     = '0;
    e.hit = 1'b1;
    wr_is(cnt_high(HITS), 32'h0000_0012, 1'b0);
    fork
      wr_is(cnt_low(HITS), 32'h0000_0100, 1'b0);
      pulse_evt(e, 1);  // in the setup phase, counted at the end of the access
    join
    rd_is(cnt_low(HITS), 32'h0000_0100);
    rd_is(cnt_high(HITS), 32'h0000_0012);

    // A high-word write in the cycle of an increment loads the latch only
    fork
      wr_is(cnt_high(HITS), 32'h0000_0077, 1'b0);
      pulse_evt(e, 1);
    join
    rd_is(cnt_high(HITS), 32'h0000_0077);
    rd_is(cnt_low(HITS), 32'h0000_0101);
    rd_is(cnt_high(HITS), 32'h0000_0012);
  endtask

  // Random events and tree exits against random reads, writes and commits
  bit traffic_on = 1'b0;

  task automatic traffic();
    kt_evt_t e;
    forever begin
      @(posedge clk);
      #1;
      if (!traffic_on) begin
        evt       = '0;
        tree_done = 1'b0;
        break;
      end
      e         = kt_evt_t'($bits(kt_evt_t)'($urandom));
      e.rx_pkt  = ($urandom_range(0, 3) == 0) && (m_inflight[m_active] < 200) && !first_hold;
      evt       = e;
      tree_done = 1'b0;
      for (int b = 0; b < 2; b++) begin
        if (m_inflight[b] > 0 && $urandom_range(0, 2) == 0) begin
          tree_done = 1'b1;
          tree_bank = 1'(b);
        end
      end
      occupancy   = ($urandom_range(0, 3) == 0) ? 14'($urandom_range(1, 8192)) : 14'd0;
      parser_busy = ($urandom_range(0, 3) == 0);
      meta_valid  = ($urandom_range(0, 3) == 0);
      pipe_idle   = ($urandom_range(0, 3) != 0);
      flush_busy  = ($urandom_range(0, 3) == 0);
    end
  endtask

  task automatic random_accesses(input int n);
    logic [11:0] a;
    logic [31:0] d;
    logic [ 3:0] s;
    logic [31:0] data;
    bit          err;
    bit          write;
    for (int i = 0; i < n; i++) begin
      case ($urandom_range(
          0, 5
      ))
        0:       a = 12'(4 * $urandom_range(0, 9));
        1, 2:    a = CNT_BASE + 12'(4 * $urandom_range(0, 2 * NumCnt - 1));
        3:       a = NODE_BASE + 12'(4 * $urandom_range(0, Nodes));
        4:       a = CMD;
        default: a = 12'($urandom);
      endcase
      write = $urandom_range(0, 1) == 1;
      d     = $urandom;
      if (a == CMD) d = 32'($urandom_range(0, 3));
      if (a == CTRL) d = d & 32'h0000_0FFF;
      if (a == TSCALE) d = 32'($urandom_range(0, 22));
      s = ($urandom_range(0, 7) == 0) ? 4'($urandom) : 4'hF;
      // An unknown node is written before it is read
      if (is_node(a) && !write && !m_node_known[!m_active][node_of(a)]) write = 1'b1;
      apb(a, write, d, s, data, err);
    end
  endtask

  task automatic test_random();
    $display("random traffic");
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    random_accesses(3000);
    traffic_on = 1'b0;
    step(2);
    occupancy   = '0;
    parser_busy = 1'b0;
    meta_valid  = 1'b0;
    pipe_idle   = 1'b1;
    flush_busy  = 1'b0;
    step(2);
    check(flush_pulses == m_flushes, $sformatf(
          "%0d flush pulses for %0d flushes", flush_pulses, m_flushes));
  endtask

  task automatic test_reset_in_traffic();
    $display("reset in traffic");
    wr(CTRL, 32'h0000_0C47);
    wr(AGE_TIMEOUT, 32'h10);
    traffic_on = 1'b1;
    fork
      traffic();
    join_none
    fork
      random_accesses(200);
      begin
        step(150);
        #2;
        rst_n = 1'b0;  // between edges
        #10;
        rst_n = 1'b1;
      end
    join
    traffic_on = 1'b0;
    step(2);
    // Packets still in flight before the reset are gone from the counts
    rst_n       = 1'b0;
    occupancy   = '0;
    parser_busy = 1'b0;
    meta_valid  = 1'b0;
    pipe_idle   = 1'b1;
    flush_busy  = 1'b0;
    init_done   = 1'b0;
    step(2);
    rst_n = 1'b1;
    test_reset_values();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 256; i++) m_node_known[b][i] = 1'b0;
    end
    model_reset();
    m_flushes = 0;
    step(3);
    rst_n = 1'b1;
    test_reset_values();
    test_held_access();
    test_read_write();
    test_pslverr();
    test_tscale_rule();
    test_tscale_first_beat();
    test_banks();
    test_node_window();
    test_counters();
    test_random();
    test_reset_in_traffic();
    step(5);
    $display("regs: %0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "register file test failed");
    $finish;
  end

endmodule
