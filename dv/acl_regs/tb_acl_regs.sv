// ACL register unit testbench with a model written from the ACL's register map and row rules.

module tb_acl_regs;
  import kt_pkg::*;
  import kt_acl_pkg::*;

  // ---------------------------------------------------------------------------
  // MAP FROM THE SPECIFICATION
  // ---------------------------------------------------------------------------
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] COMMIT = 12'h00C;
  localparam logic [11:0] QUOTA = 12'h010;
  localparam logic [11:0] MISS_ACTION = 12'h014;
  localparam logic [11:0] NON_IP_ACTION = 12'h018;
  localparam logic [11:0] UNPARSED_ACTION = 12'h01C;
  localparam logic [11:0] ROOT0_LO = 12'h020;
  localparam logic [11:0] ROOT0_HI = 12'h024;
  localparam logic [11:0] ROOT1_LO = 12'h028;
  localparam logic [11:0] ROOT1_HI = 12'h02C;
  localparam logic [11:0] NODE_INDEX = 12'h040;
  localparam logic [11:0] NODE_LO = 12'h044;
  localparam logic [11:0] NODE_HI = 12'h048;
  localparam logic [11:0] RULE_SLOT = 12'h060;
  localparam logic [11:0] RULE_WORD0 = 12'h080;
  localparam logic [11:0] RULE_WORD13 = 12'h0B4;
  localparam logic [11:0] CNT_BASE = 12'h100;
  localparam logic [31:0] ID_VALUE = 32'h4B41_0102;

  localparam int Words = 14;
  localparam int NumCnt = 9;
  localparam int VERDICTS = 0;
  localparam int HITS = 1;
  localparam int MISSES = 2;
  localparam int NON_IP = 3;
  localparam int UNPARSED = 4;
  localparam int NODE_ERRORS = 5;
  localparam int IN_STALLS = 6;
  localparam int FORCED_SLOTS = 7;
  localparam int COMMITS = 8;

  localparam int NodeLandMax = 3;  // cycles from pending to memory
  localparam int RuleLandMax = 216;
  localparam int CntSettle = 3;  // cycles after the last event until every count is in
  localparam int Hist = 4;
  localparam int SlotCycles = 3;

  function automatic logic [11:0] word_addr(input int w);
    return RULE_WORD0 + 12'(4 * w);
  endfunction

  function automatic logic [11:0] cnt_low(input int c);
    return CNT_BASE + 12'(8 * c);
  endfunction

  function automatic logic [11:0] cnt_high(input int c);
    return CNT_BASE + 12'(8 * c + 4);
  endfunction

  // Node words by the field table: internal node and leaf
  function automatic logic [31:0] inner_lo(input int chunk, input int shift, input int width,
                                           input int base);
    return (32'(chunk) << 20) | (32'(shift) << 16) | (32'(width) << 12) | 32'(base);
  endfunction

  function automatic logic [38:0] leaf_row(input int count, input int s0, input int s1,
                                           input int s2);
    return (39'(1) << 38) | (39'(count) << 33) | (39'(s2) << 22) | (39'(s1) << 11) | 39'(s0);
  endfunction

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  `include "apb_driver.svh"

  logic                                 port_mode;
  logic                                 node_wr_valid;
  logic        [        KA_LEVEL_W-1:0] node_wr_level;
  logic        [    KA_NODE_ADDR_W-1:0] node_wr_index;
  ka_node_t                             node_wr_row;
  logic                                 node_wr_done = 1'b0;
  logic                                 rule_wr_valid;
  logic        [         KA_SLOT_W-1:0] rule_wr_slot;
  ka_rule_t                             rule_wr_row;
  logic                                 rule_wr_done = 1'b0;
  ka_program_t                          shadow;
  logic                                 commit_req;
  logic                                 commit_done = 1'b0;
  logic                                 old_live = 1'b0;
  logic                                 programmed = 1'b0;
  logic        [          KA_GEN_W-1:0] generation = '0;
  ka_evt_t                              evt = '0;
  logic                                 in_stall = 1'b0;

  kt_acl_regs u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .paddr_i        (paddr),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .port_mode_o    (port_mode),
      .node_wr_valid_o(node_wr_valid),
      .node_wr_level_o(node_wr_level),
      .node_wr_index_o(node_wr_index),
      .node_wr_row_o  (node_wr_row),
      .node_wr_done_i (node_wr_done),
      .rule_wr_valid_o(rule_wr_valid),
      .rule_wr_slot_o (rule_wr_slot),
      .rule_wr_row_o  (rule_wr_row),
      .rule_wr_done_i (rule_wr_done),
      .shadow_o       (shadow),
      .commit_req_o   (commit_req),
      .commit_done_i  (commit_done),
      .old_live_i     (old_live),
      .programmed_i   (programmed),
      .generation_i   (generation),
      .evt_i          (evt),
      .in_stall_i     (in_stall)
  );

  // ---------------------------------------------------------------------------
  // MODEL
  // ---------------------------------------------------------------------------
  typedef struct {
    int          level;
    int          index;
    logic [38:0] row;
  } node_wr_t;

  typedef struct {
    int           slot;
    logic [428:0] row;
  } rule_wr_t;

  logic [31:0] m_ctrl;
  logic [31:0] m_quota;
  logic [31:0] m_miss;
  logic [31:0] m_non_ip;
  logic [31:0] m_unparsed;
  logic [31:0] m_root_lo [2];
  logic [38:0] m_root    [2];
  logic [31:0] m_node_index;
  logic [31:0] m_node_lo;
  logic [31:0] m_node_hi;
  logic [31:0] m_rule_slot;
  logic [31:0] m_word    [Words];
  node_wr_t    m_node_pend[$];
  rule_wr_t    m_rule_pend[$];

  // Rows as the lookup side wrote them into its memories
  logic [38:0] mem_node  [int];
  logic [428:0] mem_rule [int];
  int          n_node_writes = 0;
  int          n_rule_writes = 0;

  // Counters and the shared latch
  logic [63:0] m_cnt     [NumCnt];
  logic [31:0] m_latch;
  logic [63:0] m_amount  [NumCnt] [Hist];
  bit          pend_latch;
  logic [31:0] pend_latch_value;
  longint      cyc = 0;

  int          n_pass = 0;
  int          n_fail = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 40) $display("%0t ERROR %s", $time, what);
    end
  endfunction

  function automatic void model_reset();
    m_ctrl       = '0;
    m_quota      = '0;
    m_miss       = '0;
    m_non_ip     = '0;
    m_unparsed   = '0;
    m_root_lo[0] = '0;
    m_root_lo[1] = '0;
    m_root[0]    = {7'h40, 32'h0};
    m_root[1]    = {7'h40, 32'h0};
    m_node_index = 32'h0001_0000;
    m_node_lo    = '0;
    m_node_hi    = '0;
    m_rule_slot  = '0;
    for (int w = 0; w < Words; w++) m_word[w] = '0;
    m_node_pend.delete();
    m_rule_pend.delete();
    for (int c = 0; c < NumCnt; c++) begin
      m_cnt[c] = '0;
      for (int h = 0; h < Hist; h++) m_amount[c][h] = '0;
    end
    m_latch    = '0;
    pend_wr    = 1'b0;
    pend_latch = 1'b0;
  endfunction

  // ADDRESS CLASSES
  function automatic bit is_word(input logic [11:0] a);
    return (a >= RULE_WORD0) && (a <= RULE_WORD13) && (a[1:0] == 0);
  endfunction

  function automatic bit is_cnt(input logic [11:0] a);
    return (a >= CNT_BASE) && (int'(a) < int'(CNT_BASE) + 8 * NumCnt) && (a[1:0] == 0);
  endfunction

  function automatic bit is_cnt_high(input logic [11:0] a);
    return is_cnt(a) && a[2];
  endfunction

  function automatic int cnt_of(input logic [11:0] a);
    return (int'(a) - int'(CNT_BASE)) / 8;
  endfunction

  function automatic bit is_mapped(input logic [11:0] a);
    case (a)
      ID, CTRL, STATUS, COMMIT, QUOTA, MISS_ACTION, NON_IP_ACTION, UNPARSED_ACTION, ROOT0_LO,
          ROOT0_HI, ROOT1_LO, ROOT1_HI, NODE_INDEX, NODE_LO, NODE_HI, RULE_SLOT:
      return 1;
      default: return is_word(a) || is_cnt(a);
    endcase
  endfunction

  // ROW RULES
  // An internal node from its low word: CHUNK 24:20, SHIFT 19:16, WIDTH 15:12, BASE 10:0
  function automatic bit inner_ok(input logic [31:0] lo);
    int chunk = int'(lo[24:20]);
    int shift = int'(lo[19:16]);
    int width = int'(lo[15:12]);
    int base = int'(lo[10:0]);
    if (chunk > 18 || width < 1 || width > 11 || shift + width > 16) return 0;
    return (base % (1 << width)) == 0;
  endfunction

  function automatic bit exp_err(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                 input logic [3:0] strb);
    if (!is_mapped(a)) return 1;
    if (!wr) return 0;
    if (a == ID || a == STATUS || strb != 4'hF) return 1;
    case (a)
      QUOTA:      return int'(d[1:0]) + int'(d[3:2]) > 3;
      NODE_INDEX: return d[18:16] == 0 || d[15:0] > 2047;
      RULE_SLOT:  return d[15:0] > 2047;
      NODE_HI:    return !d[6] && (m_node_index[18:16] == 7 || !inner_ok(m_node_lo));
      ROOT0_HI:   return !d[6] && !inner_ok(m_root_lo[0]);
      ROOT1_HI:   return !d[6] && !inner_ok(m_root_lo[1]);
      RULE_WORD13: return m_word[8][7:0] > 128 || m_word[8][15:8] > 128;
      default:    return 0;
    endcase
  endfunction

  function automatic logic [428:0] staged_rule(input logic [31:0] last);
    logic [428:0] row;
    for (int w = 0; w < Words - 1; w++) row[32*w+:32] = m_word[w];
    row[428:416] = last[12:0];
    return row;
  endfunction

  // Accepted writes, applied at the edge that ends the access. A counter's
  // high word loads the latch, and its low word sets the count to the latch
  // above the written word, after that edge's increment, which is lost.
  function automatic void model_write(input logic [11:0] a, input logic [31:0] d);
    node_wr_t node;
    rule_wr_t rule;
    if (is_cnt_high(a)) m_latch = d;
    else if (is_cnt(a)) m_cnt[cnt_of(a)] = {m_latch, d};
    case (a)
      CTRL:            m_ctrl = d & 32'h1;
      QUOTA:           m_quota = d & 32'hF;
      MISS_ACTION:     m_miss = d & 32'hFF;
      NON_IP_ACTION:   m_non_ip = d & 32'hFF;
      UNPARSED_ACTION: m_unparsed = d & 32'hFF;
      ROOT0_LO:        m_root_lo[0] = d;
      ROOT1_LO:        m_root_lo[1] = d;
      ROOT0_HI:        m_root[0] = {d[6:0], m_root_lo[0]};
      ROOT1_HI:        m_root[1] = {d[6:0], m_root_lo[1]};
      NODE_INDEX:      m_node_index = d & 32'h0007_FFFF;
      NODE_LO:         m_node_lo = d;
      NODE_HI: begin
        m_node_hi  = d & 32'h7F;
        node.level = int'(m_node_index[18:16]);
        node.index = int'(m_node_index[15:0]);
        node.row   = {d[6:0], m_node_lo};
        check(m_node_pend.size() == 0, "node last word accepted into a full pending register");
        m_node_pend.push_back(node);
      end
      RULE_SLOT: m_rule_slot = d & 32'hFFFF;
      RULE_WORD13: begin
        m_word[13] = d & 32'h1FFF;
        rule.slot  = int'(m_rule_slot);
        rule.row   = staged_rule(d);
        check(m_rule_pend.size() == 0, "rule last word accepted into a full pending register");
        m_rule_pend.push_back(rule);
      end
      default: if (is_word(a)) m_word[(int'(a) - int'(RULE_WORD0)) / 4] = d;
    endcase
  endfunction

  function automatic logic [63:0] evt_amount(input int c, input ka_evt_t e, input logic stall);
    case (c)
      VERDICTS:     return 64'(e.verdict);
      HITS:         return 64'(e.hit);
      MISSES:       return 64'(e.miss);
      NON_IP:       return 64'(e.non_ip);
      UNPARSED:     return 64'(e.unparsed);
      NODE_ERRORS:  return 64'(e.node_error);
      IN_STALLS:    return 64'(stall);
      FORCED_SLOTS: return 64'(e.forced_slot);
      COMMITS:      return 64'(e.commit);
      default:      return 0;
    endcase
  endfunction

  // Cycle n runs from edge n to edge n + 1. At each edge the lookup side's
  // row writes are taken first, then the write of the access that ended.
  always @(negedge rst_n) model_reset();

  always @(posedge clk) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      // An event's increment lands one edge after the edge that ends its cycle
      for (int c = 0; c < NumCnt; c++) begin
        m_cnt[c] = m_cnt[c] + m_amount[c][(cyc+Hist-1)%Hist];
        m_amount[c][cyc%Hist] = evt_amount(c, evt, in_stall);
      end
      if (node_wr_done) begin
        check(m_node_pend.size() == 1, "node row written with none pending");
        if (m_node_pend.size() != 0) begin
          mem_node[m_node_pend[0].level*4096+m_node_pend[0].index] = node_wr_row;
          m_node_pend.delete(0);
          n_node_writes++;
        end
      end
      if (rule_wr_done) begin
        check(m_rule_pend.size() == 1, "rule row written with none pending");
        if (m_rule_pend.size() != 0) begin
          mem_rule[m_rule_pend[0].slot] = rule_wr_row;
          m_rule_pend.delete(0);
          n_rule_writes++;
        end
      end
      if (pend_wr) begin
        model_write(pend_addr, pend_data);
        pend_wr = 1'b0;
      end
      if (pend_latch) begin
        m_latch    = pend_latch_value;
        pend_latch = 1'b0;
      end
    end
    cyc++;
  end

  function automatic void check_counter(input logic [11:0] a, input logic [31:0] value);
    int c = cnt_of(a);
    logic [31:0] expect_value;
    expect_value = is_cnt_high(a) ? m_latch : m_cnt[c][31:0];
    if (!is_cnt_high(a)) begin
      pend_latch       = 1'b1;
      pend_latch_value = m_cnt[c][63:32];
    end
    check(expect_value === value, $sformatf("counter word 0x%03h read 0x%08h, model 0x%08h (count 0x%016h)", a,
                                            value, expect_value, m_cnt[c]));
  endfunction

  function automatic logic [31:0] exp_status();
    return {16'h0, generation, 4'h0, m_rule_pend.size() != 0, m_node_pend.size() != 0, programmed,
            old_live};
  endfunction

  function automatic logic [31:0] exp_read(input logic [11:0] a);
    if (is_word(a)) return m_word[(int'(a) - int'(RULE_WORD0)) / 4];
    case (a)
      ID:              return ID_VALUE;
      CTRL:            return m_ctrl;
      STATUS:          return exp_status();
      COMMIT:          return 32'h0;
      QUOTA:           return m_quota;
      MISS_ACTION:     return m_miss;
      NON_IP_ACTION:   return m_non_ip;
      UNPARSED_ACTION: return m_unparsed;
      ROOT0_LO:        return m_root_lo[0];
      ROOT1_LO:        return m_root_lo[1];
      ROOT0_HI:        return 32'(m_root[0][38:32]);
      ROOT1_HI:        return 32'(m_root[1][38:32]);
      NODE_INDEX:      return m_node_index;
      NODE_LO:         return m_node_lo;
      NODE_HI:         return m_node_hi;
      RULE_SLOT:       return m_rule_slot;
      default:         return 32'hx;
    endcase
  endfunction

  function automatic void check_response(input logic [11:0] a, input bit wr, input logic [31:0] d,
                                         input logic [3:0] strb, input bit e_err);
    if (wr || e_err) return;
    if (is_cnt(a)) begin
      check_counter(a, prdata);
    end else begin
      check(prdata === exp_read(a), $sformatf(
            "read 0x%03h got 0x%08h expected 0x%08h", a, prdata, exp_read(a)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // LOOKUP SIDE
  // ---------------------------------------------------------------------------
  // Row writes land a set number of cycles after their row becomes pending.
  // A commit takes effect at a slot boundary once OLD_LIVE is clear and no row
  // is pending, which is the rule of the lookup side, then sets PROGRAMMED and
  // steps the generation.
  int          node_delay = 1;  // cycles from pending to the write
  int          rule_delay = 4;
  bit          rule_random = 1'b1;
  int          node_wait = 0;
  int          rule_wait = 0;
  int          phase = 0;
  int          n_commits = 0;
  ka_program_t committed;
  longint      last_done_cycle = -1;

  initial begin
    forever begin
      @(posedge clk);
      #1;
      node_wr_done = 1'b0;
      rule_wr_done = 1'b0;
      commit_done  = 1'b0;
      if (!rst_n) begin
        node_wait  = 0;
        rule_wait  = 0;
        phase      = 0;
        old_live   = 1'b0;
        continue;
      end
      phase = (phase + 1) % SlotCycles;
      if (node_wr_valid) begin
        if (node_wait >= node_delay) begin
          node_wr_done = 1'b1;
          node_wait    = 0;
        end else begin
          node_wait++;
        end
      end
      if (rule_wr_valid) begin
        if (rule_wait >= rule_delay) begin
          rule_wr_done = 1'b1;
          rule_wait    = 0;
          if (rule_random) rule_delay = $urandom_range(0, 6);
        end else begin
          rule_wait++;
        end
      end
      if (commit_req && !old_live && !node_wr_valid && !rule_wr_valid && phase == 0) begin
        commit_done = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      programmed <= 1'b0;
      generation <= '0;
    end else if (commit_done) begin
      committed = shadow;
      programmed <= 1'b1;
      generation <= generation + 1'b1;
      n_commits++;
      last_done_cycle = cyc;
    end
  end

  // ---------------------------------------------------------------------------
  // EVERY-CYCLE CHECKS
  // ---------------------------------------------------------------------------
  // Inputs change 1 ns after the edge and outputs are sampled 2 ns before it.
  // The outputs are decoded by the field positions of the specification.
  bit in_commit;  // a COMMIT with bit 0 set is in its access phase
  localparam int HoldWatchdog = 8192;  // far above any wait the bench itself causes
  int hold_cycles = 0;
  int hold_max_seen = 0;

  function automatic bit waiting_write();
    if (!(psel && penable && pwrite) || pstrb != 4'hF) return 0;
    if (exp_err(paddr, 1'b1, pwdata, pstrb)) return 0;
    if (paddr == COMMIT) return pwdata[0] && !commit_done;
    if (paddr == NODE_HI) return m_node_pend.size() != 0 && !node_wr_done;
    if (paddr == RULE_WORD13) return m_rule_pend.size() != 0 && !rule_wr_done;
    return 0;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      #8;
      if (!rst_n) begin
        check(pready === 1'b0, "pready high in reset");
        hold_cycles = 0;
      end else begin
        if (psel && penable) begin
          check(pready === !waiting_write(), $sformatf(
                "pready %b in an access phase to 0x%03h, the wait rule gives %b", pready, paddr,
                !waiting_write()));
          hold_cycles = pready ? 0 : hold_cycles + 1;
          if (hold_cycles > hold_max_seen) hold_max_seen = hold_cycles;
          if (hold_cycles > HoldWatchdog) begin
            $fatal(1, "access phase to 0x%03h held for %0d cycles", paddr, hold_cycles);
          end
        end
        check(port_mode === m_ctrl[0], "port_mode_o");
        check(shadow.root0 === m_root[0] && shadow.root1 === m_root[1], $sformatf(
              "root shadows %h %h, model %h %h", shadow.root0, shadow.root1, m_root[0], m_root[1]));
        check({shadow.quota.q1, shadow.quota.q0} === m_quota[3:0], "quota shadow");
        check(shadow.miss_action === m_miss[7:0] && shadow.non_ip_action === m_non_ip[7:0]
              && shadow.unparsed_action === m_unparsed[7:0], "default action shadows");
        check(node_wr_valid === (m_node_pend.size() != 0), "node_wr_valid_o");
        if (node_wr_valid && m_node_pend.size() != 0) begin
          check(int'(node_wr_level) == m_node_pend[0].level
                && int'(node_wr_index) == m_node_pend[0].index
                && node_wr_row === m_node_pend[0].row, $sformatf(
                "pending node %0d.%0d %h, staged %0d.%0d %h", node_wr_level, node_wr_index,
                node_wr_row, m_node_pend[0].level, m_node_pend[0].index, m_node_pend[0].row));
        end
        check(rule_wr_valid === (m_rule_pend.size() != 0), "rule_wr_valid_o");
        if (rule_wr_valid && m_rule_pend.size() != 0) begin
          check(int'(rule_wr_slot) == m_rule_pend[0].slot && rule_wr_row === m_rule_pend[0].row,
                $sformatf("pending rule slot %0d, staged %0d", rule_wr_slot, m_rule_pend[0].slot));
        end
        // COMMIT asks from the cycle after its access phase starts until the
        // lookup side answers
        in_commit = psel && penable && pwrite && paddr == COMMIT && pwdata[0] && pstrb == 4'hF;
        if (!in_commit) check(commit_req === 1'b0, "commit_req_o outside a COMMIT");
        else if (hold_cycles > 1 || commit_done) check(commit_req === 1'b1, "commit_req_o in a COMMIT");
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  function automatic ka_evt_t random_evt(input int density);
    ka_evt_t e = '0;
    if ($urandom_range(99) < density) e = ka_evt_t'($urandom);
    return e;
  endfunction

  // The event input of counter c alone
  function automatic void set_event(input int c);
    evt = '0;
    in_stall = 1'b0;
    case (c)
      VERDICTS: evt.verdict = 1'b1;
      HITS: evt.hit = 1'b1;
      MISSES: evt.miss = 1'b1;
      NON_IP: evt.non_ip = 1'b1;
      UNPARSED: evt.unparsed = 1'b1;
      NODE_ERRORS: evt.node_error = 1'b1;
      IN_STALLS: in_stall = 1'b1;
      FORCED_SLOTS: evt.forced_slot = 1'b1;
      default: evt.commit = 1'b1;
    endcase
  endfunction

  task automatic write_node(input int level, input int index, input logic [38:0] row,
                            input bit expect_err = 0);
    wr_is(NODE_INDEX, (32'(level) << 16) | 32'(index), 1'b0);
    wr_is(NODE_LO, row[31:0], 1'b0);
    wr_is(NODE_HI, 32'(row[38:32]), expect_err);
  endtask

  task automatic write_rule(input int slot, input logic [428:0] row, input bit shuffle = 1);
    int order[Words - 1];
    for (int w = 0; w < Words - 1; w++) order[w] = w;
    if (shuffle) order.shuffle();
    wr_is(RULE_SLOT, 32'(slot), 1'b0);
    foreach (order[i]) wr_is(word_addr(order[i]), row[32*order[i]+:32], 1'b0);
    wr_is(RULE_WORD13, 32'(row[428:416]), 1'b0);
  endtask

  function automatic logic [428:0] random_rule();
    logic [428:0] row;
    for (int w = 0; w < Words; w++) row[32*w+:32] = $urandom;
    row[263:256] = 8'($urandom_range(0, 128));
    row[271:264] = 8'($urandom_range(0, 128));
    return row;
  endfunction

  // A row that never lands would leave the bench waiting, so the wait is cut
  // off well past the specification's bounds
  localparam int SettleMax = 4096;

  task automatic settle_rows();
    int cycles = 0;
    while (m_node_pend.size() != 0 || m_rule_pend.size() != 0) begin
      step();
      cycles++;
      if (cycles > SettleMax) $fatal(1, "pending rows not written after %0d cycles", cycles);
    end
    step();
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    $display("reset values");
    rd_is(ID, ID_VALUE);
    rd_is(CTRL, 32'h0);
    rd_is(STATUS, 32'h0);
    rd_is(COMMIT, 32'h0);
    rd_is(QUOTA, 32'h0);
    rd_is(MISS_ACTION, 32'h0);
    rd_is(NON_IP_ACTION, 32'h0);
    rd_is(UNPARSED_ACTION, 32'h0);
    rd_is(ROOT0_LO, 32'h0);
    rd_is(ROOT0_HI, 32'h40);
    rd_is(ROOT1_LO, 32'h0);
    rd_is(ROOT1_HI, 32'h40);
    rd_is(NODE_INDEX, 32'h0001_0000);
    rd_is(NODE_LO, 32'h0);
    rd_is(NODE_HI, 32'h0);
    rd_is(RULE_SLOT, 32'h0);
    for (int w = 0; w < Words; w++) rd_is(word_addr(w), 32'h0);
    for (int c = 0; c < NumCnt; c++) begin
      rd_is(cnt_low(c), 32'h0);
      rd_is(cnt_high(c), 32'h0);
    end
    check(!port_mode && !node_wr_valid && !rule_wr_valid && !commit_req, "outputs after reset");
    check(shadow.root0 === {1'b1, 38'h0} && shadow.root1 === {1'b1, 38'h0}
          && shadow.quota === '0 && shadow.miss_action === '0 && shadow.non_ip_action === '0
          && shadow.unparsed_action === '0, "program shadows after reset");
  endtask

  // Every field at its own bit, reserved bits dropped
  task automatic test_fields();
    $display("register fields");
    for (int b = 0; b < 32; b++) begin
      wr_is(CTRL, 32'(1) << b, 1'b0);
      rd_is(CTRL, (b == 0) ? 32'h1 : 32'h0);
      wr_is(MISS_ACTION, 32'(1) << b, 1'b0);
      rd_is(MISS_ACTION, (b < 8) ? 32'(1) << b : 32'h0);
      wr_is(NON_IP_ACTION, 32'(1) << b, 1'b0);
      rd_is(NON_IP_ACTION, (b < 8) ? 32'(1) << b : 32'h0);
      wr_is(UNPARSED_ACTION, 32'(1) << b, 1'b0);
      rd_is(UNPARSED_ACTION, (b < 8) ? 32'(1) << b : 32'h0);
      wr_is(ROOT0_LO, 32'(1) << b, 1'b0);
      rd_is(ROOT0_LO, 32'(1) << b);
      wr_is(ROOT1_LO, ~(32'(1) << b), 1'b0);
      rd_is(ROOT1_LO, ~(32'(1) << b));
      wr_is(NODE_LO, 32'(1) << b, 1'b0);
      rd_is(NODE_LO, 32'(1) << b);
      for (int w = 0; w < Words - 1; w++) begin
        wr_is(word_addr(w), 32'(1) << ((b + w) % 32), 1'b0);
        rd_is(word_addr(w), 32'(1) << ((b + w) % 32));
      end
      wr_is(COMMIT, 32'(1) << b & 32'hFFFF_FFFE, 1'b0);
      rd_is(COMMIT, 32'h0);
    end
    check(n_commits == 0, "COMMIT with bit 0 clear does nothing");
    wr_is(CTRL, 32'hFFFF_FFFF, 1'b0);
    check(port_mode === 1'b1, "CTRL bit 0 is PORT_MODE");
    wr_is(CTRL, 32'h0, 1'b0);
    for (int q = 0; q < 16; q++) begin
      wr_is(QUOTA, 32'hFFFF_FFF0 | 32'(q), (q % 4) + (q / 4) > 3);
      rd_is(QUOTA, m_quota);
    end
    wr_is(QUOTA, 32'h9, 1'b0);  // q0 1, q1 2
    check(shadow.quota.q0 == 2'd1 && shadow.quota.q1 == 2'd2, "QUOTA q0 in bits 1:0, q1 in 3:2");
    wr_is(NODE_INDEX, 32'hFFFF_07FF, 1'b0);
    rd_is(NODE_INDEX, 32'h0007_07FF);
    wr_is(RULE_SLOT, 32'hFFFF_07FF, 1'b0);
    rd_is(RULE_SLOT, 32'h0000_07FF);
    wr_is(RULE_WORD13, 32'hFFFF_FFFF, 1'b0);
    rd_is(RULE_WORD13, 32'h0000_1FFF);
    settle_rows();
    // Root high words: bit 6 is LEAF, so a leaf of any content is accepted
    wr_is(ROOT0_LO, 32'hDEAD_BEEF, 1'b0);
    wr_is(ROOT0_HI, 32'hFFFF_FFFF, 1'b0);
    rd_is(ROOT0_HI, 32'h7F);
    check(shadow.root0 === {7'h7F, 32'hDEAD_BEEF}, "root 0 shadow takes its staged low word");
    wr_is(ROOT0_LO, 32'h0, 1'b0);
    check(shadow.root0 === {7'h7F, 32'hDEAD_BEEF}, "root low word is staged only");
    wr_is(ROOT0_HI, 32'h40, 1'b0);
    wr_is(ROOT1_HI, 32'h40, 1'b0);
  endtask

  task automatic test_pslverr();
    logic [11:0] bad[$];
    logic [31:0] v;
    $display("PSLVERR");
    bad = '{
        12'h030,
        12'h034,
        12'h038,
        12'h03C,
        12'h04C,
        12'h05C,
        12'h064,
        12'h07C,
        12'h0B8,
        12'h0FC,
        12'h148,
        12'h14C,
        12'h17C,
        12'h180,
        12'h200,
        12'hFFC,
        12'h001,
        12'h002,
        12'h003,
        12'h00E,
        12'h049,
        12'h082,
        12'h0B5,
        12'h101,
        12'h146
    };
    foreach (bad[i]) begin
      rd(bad[i], v);
      wr(bad[i], 32'hFFFF_FFFF);
    end
    for (int i = 0; i < 300; i++) begin
      v = $urandom;
      if (!is_mapped(v[11:0])) begin
        rd(v[11:0], v);
        wr(v[11:0], $urandom);
      end
    end
    wr_is(ID, 32'h0, 1'b1);
    wr_is(STATUS, 32'hF, 1'b1);
    rd_is(ID, ID_VALUE);
    // Partial strobes, COMMIT among them, which then never waits
    for (int s = 0; s < 15; s++) begin
      wr_is(CTRL, 32'h1, 1'b1, 4'(s));
      wr_is(COMMIT, 32'h1, 1'b1, 4'(s));
      wr_is(QUOTA, 32'h1, 1'b1, 4'(s));
      wr_is(MISS_ACTION, 32'h5A, 1'b1, 4'(s));
      wr_is(ROOT1_LO, 32'h5A, 1'b1, 4'(s));
      wr_is(ROOT1_HI, 32'h40, 1'b1, 4'(s));
      wr_is(NODE_INDEX, 32'h0002_0005, 1'b1, 4'(s));
      wr_is(NODE_HI, 32'h40, 1'b1, 4'(s));
      wr_is(RULE_SLOT, 32'h5, 1'b1, 4'(s));
      wr_is(word_addr(s % Words), 32'h5, 1'b1, 4'(s));
      wr_is(cnt_low(s % NumCnt), 32'h5, 1'b1, 4'(s));
      wr_is(cnt_high(s % NumCnt), 32'h5, 1'b1, 4'(s));
    end
    check(n_commits == 0 && !node_wr_valid && !rule_wr_valid, "refused writes start nothing");
    // NODE_INDEX range
    wr_is(NODE_INDEX, 32'h0000_0005, 1'b1);
    wr_is(NODE_INDEX, 32'h0001_0800, 1'b1);
    wr_is(NODE_INDEX, 32'h0007_FFFF, 1'b1);
    wr_is(NODE_INDEX, 32'h0008_0001, 1'b1);  // level bits 18:16 are 0
    for (int l = 1; l <= 7; l++) wr_is(NODE_INDEX, (32'(l) << 16) | 32'd2047, 1'b0);
    rd_is(NODE_INDEX, 32'h0007_07FF);
    // RULE_SLOT range
    wr_is(RULE_SLOT, 32'd2048, 1'b1);
    wr_is(RULE_SLOT, 32'h0000_FFFF, 1'b1);
    wr_is(RULE_SLOT, 32'd2047, 1'b0);
    rd_is(RULE_SLOT, 32'd2047);
  endtask

  // Internal nodes at every field limit, at levels 1 to 7 and at both roots
  task automatic test_node_checks();
    logic [31:0] lo[$];
    int accepted;
    $display("node and root checks");
    lo = '{
        inner_lo(18, 0, 1, 0),
        inner_lo(19, 0, 1, 0),
        inner_lo(31, 0, 1, 0),
        inner_lo(0, 0, 0, 0),
        inner_lo(0, 0, 11, 0),
        inner_lo(0, 0, 12, 0),
        inner_lo(0, 0, 15, 0),
        inner_lo(0, 5, 11, 0),
        inner_lo(0, 6, 11, 0),
        inner_lo(0, 15, 1, 0),
        inner_lo(0, 15, 2, 0),
        inner_lo(3, 12, 4, 2032),
        inner_lo(3, 12, 4, 2040),
        inner_lo(3, 12, 4, 2047),
        inner_lo(3, 0, 1, 1),
        inner_lo(3, 0, 1, 2046),
        inner_lo(3, 0, 11, 1024),
        inner_lo(3, 0, 10, 1024),
        inner_lo(7, 3, 3, 8) | 32'hFE00_0800  // reserved bits set
    };
    for (int i = 0; i < 200; i++) lo.push_back($urandom & 32'h01FF_FFFF);
    accepted = 0;
    foreach (lo[i]) begin
      for (int l = 1; l <= 7; l++) begin
        write_node(l, (i * 7 + l) % 2048, {7'h00, lo[i]}, l == 7 || !inner_ok(lo[i]));
        if (l != 7 && inner_ok(lo[i])) accepted++;
      end
      // The refused last word leaves the staging register as it was
      rd_is(NODE_HI, m_node_hi);
      wr_is(ROOT0_LO, lo[i], 1'b0);
      wr_is(ROOT0_HI, 32'h0, !inner_ok(lo[i]));
      wr_is(ROOT1_LO, lo[i] ^ 32'h0000_1000, 1'b0);
      wr_is(ROOT1_HI, 32'h3F, !inner_ok(lo[i] ^ 32'h0000_1000));
    end
    check(accepted > 20, "legal internal nodes were written");
    // A leaf is accepted at every level with any count and slots
    for (int l = 1; l <= 7; l++) begin
      write_node(l, 2047 - l, leaf_row(l % 4, l, 2047, 1024), 1'b0);
    end
    settle_rows();
    wr_is(ROOT0_HI, 32'h40, 1'b0);
    wr_is(ROOT1_HI, 32'h40, 1'b0);
  endtask

  task automatic test_rule_checks();
    logic [428:0] row;
    $display("rule checks");
    row = random_rule();
    for (int s = 0; s < 4; s++) begin
      logic [7:0] slen = (s == 0) ? 8'd128 : (s == 1) ? 8'd129 : (s == 2) ? 8'd0 : 8'd255;
      logic [7:0] dlen = (s == 0) ? 8'd128 : (s == 1) ? 8'd0 : (s == 2) ? 8'd129 : 8'd128;
      row[263:256] = slen;
      row[271:264] = dlen;
      wr_is(RULE_SLOT, 32'(100 + s), 1'b0);
      for (int w = 0; w < Words - 1; w++) wr_is(word_addr(w), row[32*w+:32], 1'b0);
      wr_is(RULE_WORD13, 32'(row[428:416]), s != 0);
      rd_is(RULE_WORD13, m_word[13]);
      settle_rows();
    end
    check(mem_rule.exists(100) && !mem_rule.exists(101) && !mem_rule.exists(102)
          && !mem_rule.exists(103), "only the legal rule row was written");
  endtask

  // Staged words in any order, kept for later rows, rows landing as staged
  task automatic test_staging();
    logic [428:0] row;
    logic [428:0] rows[int];
    logic [38:0] nodes[int];
    int slot;
    $display("row staging");
    for (int i = 0; i < 40; i++) begin
      slot = $urandom_range(0, 2047);
      row = random_rule();
      write_rule(slot, row);
      rows[slot] = row;
      // Only word 5 and the slot change for the next row
      row[191:160] = $urandom;
      slot = (slot + 1) % 2048;
      wr_is(RULE_SLOT, 32'(slot), 1'b0);
      wr_is(word_addr(5), row[191:160], 1'b0);
      wr_is(RULE_WORD13, 32'(row[428:416]), 1'b0);
      rows[slot] = row;
    end
    for (int i = 0; i < 60; i++) begin
      int level = $urandom_range(1, 7);
      int index = $urandom_range(0, 2047);
      logic [38:0] node = leaf_row($urandom_range(0, 3), $urandom_range(0, 2047),
                                   $urandom_range(0, 2047), $urandom_range(0, 2047));
      if ($urandom_range(1) && level != 7) node = {7'h00, inner_lo(2, 4, 3, 8 * $urandom_range(0, 255))};
      case ($urandom_range(2))
        0: write_node(level, index, node);
        1: begin
          wr_is(NODE_LO, node[31:0], 1'b0);
          wr_is(NODE_INDEX, (32'(level) << 16) | 32'(index), 1'b0);
          wr_is(NODE_HI, 32'(node[38:32]), 1'b0);
        end
        default: begin
          // The same low word as the row before, index and high word only
          node[31:0] = m_node_lo;
          if (!node[38] && (level == 7 || !inner_ok(node[31:0]))) node[38] = 1'b1;
          wr_is(NODE_INDEX, (32'(level) << 16) | 32'(index), 1'b0);
          wr_is(NODE_HI, 32'(node[38:32]), 1'b0);
        end
      endcase
      nodes[level*4096+index] = node;
    end
    settle_rows();
    foreach (rows[s]) check(mem_rule.exists(s) && mem_rule[s] === rows[s], $sformatf("rule slot %0d", s));
    foreach (nodes[k]) begin
      check(mem_node.exists(k) && mem_node[k] === nodes[k], $sformatf(
            "node %0d.%0d", k / 4096, k % 4096));
    end
  endtask

  // A last word that finds its pending register full waits for the write
  task automatic test_pending_wait();
    logic [428:0] row;
    logic [38:0] node;
    int count_before;
    $display("pending waits");
    node_delay = NodeLandMax - 1;
    rule_random = 0;
    rule_delay = RuleLandMax - 1;
    hold_max_seen = 0;
    node = leaf_row(1, 1, 2, 3);
    write_node(3, 10, node);
    wr_is(NODE_HI, 32'h42, 1'b0);
    check(hold_max_seen >= 1 && hold_max_seen <= NodeLandMax, $sformatf(
          "node last word waited %0d cycles", hold_max_seen));
    // A refused last word with the register full never waits. The lookup side
    // is slowed so that the leaf is still pending.
    settle_rows();
    check(mem_node[3*4096+10] === {7'h42, node[31:0]}, "waiting node row landed");
    node_delay = 20;
    wr_is(NODE_LO, inner_lo(20, 0, 1, 0), 1'b0);
    wr_is(NODE_HI, 32'h40, 1'b0);
    hold_max_seen = 0;
    wr_is(NODE_HI, 32'h00, 1'b1);
    check(hold_max_seen == 0 && m_node_pend.size() != 0, "refused node word with a row pending");
    rd_is(STATUS, exp_status());
    check(exp_status()[2] == 1'b1, "STATUS.NODE_PENDING while a node row waits");
    settle_rows();
    node_delay = NodeLandMax - 1;

    row = random_rule();
    hold_max_seen = 0;
    count_before = n_rule_writes;
    write_rule(7, row, 0);
    row[31:0] = ~row[31:0];
    wr_is(RULE_SLOT, 32'd8, 1'b0);
    wr_is(word_addr(0), row[31:0], 1'b0);
    wr_is(RULE_WORD13, 32'(row[428:416]), 1'b0);
    check(hold_max_seen > 100 && hold_max_seen <= RuleLandMax, $sformatf(
          "rule last word waited %0d cycles", hold_max_seen));
    // Refused with the register full: PSLVERR at once
    wr_is(word_addr(8), 32'h0000_8100, 1'b0);  // SLEN 0, DLEN 129
    hold_max_seen = 0;
    wr_is(RULE_WORD13, 32'h0, 1'b1);
    check(hold_max_seen == 0, "refused rule word with a row pending");
    rd_is(STATUS, exp_status());
    check(exp_status()[3] == 1'b1, "STATUS.RULE_PENDING while a rule row waits");
    settle_rows();
    check(n_rule_writes == count_before + 2 && mem_rule[8] === row, "waiting rule row landed");
    rd_is(STATUS, exp_status());
    node_delay = 1;
    rule_random = 1;
    rule_delay = 2;
  endtask

  // COMMIT waits for OLD_LIVE and for both pending registers
  task automatic test_commit();
    int count_before;
    longint start;
    $display("commit");
    count_before = n_commits;
    wr_is(MISS_ACTION, 32'h11, 1'b0);
    wr_is(NON_IP_ACTION, 32'h22, 1'b0);
    wr_is(UNPARSED_ACTION, 32'h33, 1'b0);
    wr_is(QUOTA, 32'h6, 1'b0);
    wr_is(ROOT0_LO, inner_lo(3, 8, 8, 256), 1'b0);
    wr_is(ROOT0_HI, 32'h0, 1'b0);
    rd_is(STATUS, 32'h0);
    wr_is(COMMIT, 32'h1, 1'b0);
    check(n_commits == count_before + 1 && committed.root0 === {7'h0, inner_lo(3, 8, 8, 256)}
          && committed.quota === 4'h6 && committed.miss_action == 8'h11
          && committed.non_ip_action == 8'h22 && committed.unparsed_action == 8'h33,
          "commit takes the shadows");
    rd_is(STATUS, 32'h0000_0102);

    // OLD_LIVE holds it
    old_live = 1'b1;
    start = cyc;
    fork
      wr_is(COMMIT, 32'hFFFF_FFFF, 1'b0);
      begin
        step(40);
        check(n_commits == count_before + 1 && commit_req === 1'b1, "commit waits on OLD_LIVE");
        old_live = 1'b0;
      end
    join
    check(n_commits == count_before + 2 && cyc - start >= 40, "commit after OLD_LIVE clears");

    // A rule row pending holds it, and the row lands first
    rule_random = 0;
    rule_delay = 60;
    write_rule(1999, random_rule());
    start = cyc;
    wr_is(COMMIT, 32'h1, 1'b0);
    check(n_commits == count_before + 3 && mem_rule.exists(1999), "commit after the rule row landed");
    rule_delay = 2;
    rule_random = 1;

    // A node row pending holds it
    node_delay = 2;
    write_node(5, 77, leaf_row(2, 9, 8, 7));
    wr_is(COMMIT, 32'h1, 1'b0);
    check(n_commits == count_before + 4 && mem_node.exists(5 * 4096 + 77), "commit after the node row");
    node_delay = 1;

    // Between a root's low and high words
    wr_is(ROOT1_LO, inner_lo(11, 0, 4, 16), 1'b0);
    wr_is(COMMIT, 32'h1, 1'b0);
    check(committed.root1 === m_root[1] && m_root_lo[1] == inner_lo(11, 0, 4, 16),
          "commit takes the root completed last and keeps the staged low word");
    wr_is(ROOT1_HI, 32'h0, 1'b0);
    wr_is(COMMIT, 32'h1, 1'b0);
    check(committed.root1 === {7'h0, inner_lo(11, 0, 4, 16)}, "root 1 committed");
    rd_is(STATUS, {16'h0, generation, 8'h2});
    wr_is(ROOT0_HI, 32'h40, 1'b0);
    wr_is(ROOT1_HI, 32'h40, 1'b0);
  endtask

  task automatic test_counters();
    logic [31:0] v;
    $display("counters");
    // Each event bit on its own counter
    for (int c = 0; c < NumCnt; c++) begin
      for (int k = 0; k < 3 + c; k++) begin
        set_event(c);
        step();
      end
      evt = '0;
      in_stall = 1'b0;
      step(CntSettle);
    end
    for (int c = 0; c < NumCnt; c++) begin
      rd_is(cnt_low(c), 32'(3 + c));
      rd_is(cnt_high(c), 32'h0);
    end
    // Preset near 2^64, high word first, then wrapped by events. The read
    // pairs in traffic check the latch against a carry into bit 32.
    for (int c = 0; c < NumCnt; c++) begin
      wr_is(cnt_high(c), 32'hFFFF_FFFF, 1'b0);
      wr_is(cnt_low(c), 32'hFFFF_FFF0 + 32'(c), 1'b0);
    end
    for (int c = 0; c < NumCnt; c++) begin
      rd_is(cnt_low(c), 32'hFFFF_FFF0 + 32'(c));
      rd_is(cnt_high(c), 32'hFFFF_FFFF);
    end
    fork
      begin
        repeat (200) begin
          evt = random_evt(70);
          in_stall = $urandom_range(1);
          step();
        end
        evt = '0;
        in_stall = 1'b0;
      end
      begin
        repeat (30) begin
          int c = $urandom_range(0, NumCnt - 1);
          rd(cnt_low(c), v);
          rd(cnt_high(c), v);
        end
      end
    join
    step(CntSettle);
    for (int c = 0; c < NumCnt; c++) begin
      rd(cnt_low(c), v);
      rd(cnt_high(c), v);
      check(m_cnt[c][63:32] == 32'h0 || m_cnt[c][63:32] == 32'hFFFF_FFFF,
            "preset counters near the wrap");
    end
    // A carry across bit 31 between the two reads of one count
    wr_is(cnt_high(HITS), 32'h0000_0007, 1'b0);
    wr_is(cnt_low(HITS), 32'hFFFF_FFF0, 1'b0);
    evt = '0;
    evt.hit = 1'b1;
    rd(cnt_low(HITS), v);
    step(30);
    evt = '0;
    rd_is(cnt_high(HITS), 32'h0000_0007);
    step(CntSettle);
    rd_is(cnt_high(HITS), 32'h0000_0007);
    rd(cnt_low(HITS), v);
    rd_is(cnt_high(HITS), 32'h0000_0008);
    // Reads and writes in the cycles of increments
    fork
      begin
        repeat (120) begin
          evt = random_evt(100);
          in_stall = 1'b1;
          step();
        end
        evt = '0;
        in_stall = 1'b0;
      end
      begin
        repeat (12) begin
          int c = $urandom_range(0, NumCnt - 1);
          rd(cnt_low(c), v);
          rd(cnt_high(c), v);
          wr(cnt_high(c), 32'h0000_0100);
          wr(cnt_low(c), 32'h0000_0200);
        end
      end
    join
    step(CntSettle);
    for (int c = 0; c < NumCnt; c++) begin
      rd(cnt_low(c), v);
      rd(cnt_high(c), v);
    end
  endtask

  // Single counter words through the shared latch
  task automatic test_counter_single_words();
    logic [31:0] v;
    logic [31:0] high;
    $display("single counter words");
    wr_is(cnt_high(VERDICTS), 32'h0000_0077, 1'b0);
    wr_is(cnt_low(VERDICTS), 32'h0000_0010, 1'b0);
    rd_is(cnt_low(VERDICTS), 32'h0000_0010);
    rd_is(cnt_high(VERDICTS), 32'h0000_0077);

    // A low word alone takes the latch as its high word
    wr_is(cnt_high(MISSES), 32'h0000_0005, 1'b0);
    wr_is(cnt_low(MISSES), 32'h0000_0009, 1'b0);
    rd(cnt_low(VERDICTS), v);
    wr_is(cnt_low(MISSES), 32'h0000_0001, 1'b0);
    rd_is(cnt_low(MISSES), 32'h0000_0001);
    rd_is(cnt_high(MISSES), 32'h0000_0077);

    // A high word alone changes no count, and any high word reads the latch
    rd(cnt_low(NON_IP), v);
    rd(cnt_high(NON_IP), high);
    wr_is(cnt_high(NON_IP), 32'h0000_0033, 1'b0);
    rd_is(cnt_high(COMMITS), 32'h0000_0033);
    rd_is(cnt_low(NON_IP), v);
    rd_is(cnt_high(NON_IP), high);

    // A read between the two writes of a preset
    wr_is(cnt_high(HITS), 32'h0000_0044, 1'b0);
    rd(cnt_low(VERDICTS), v);
    wr_is(cnt_low(HITS), 32'h0000_0002, 1'b0);
    rd_is(cnt_low(HITS), 32'h0000_0002);
    rd_is(cnt_high(HITS), 32'h0000_0077);
  endtask

  // An event in the setup cycle of a low-word write lands at the edge that
  // ends the access and is lost, and one in the access cycle is counted. A
  // read returns the count before an event of its setup cycle.
  task automatic test_counter_edges();
    $display("counter writes and reads at the edges of increments");
    for (int c = 0; c < NumCnt; c++) begin
      wr_is(cnt_high(c), 32'h0, 1'b0);
      fork
        wr_is(cnt_low(c), 32'h0000_0100, 1'b0);
        begin
          set_event(c);
          step(3);
          evt = '0;
          in_stall = 1'b0;
        end
      join
      step(CntSettle);
      rd_is(cnt_low(c), 32'h0000_0102);
      fork
        rd_is(cnt_low(c), 32'h0000_0102);
        begin
          set_event(c);
          step();
          evt = '0;
          in_stall = 1'b0;
        end
      join
      step(CntSettle);
      rd_is(cnt_low(c), 32'h0000_0103);
      rd_is(cnt_high(c), 32'h0);
    end
  endtask

  // Reads of a count whose low word has just carried, with the event a
  // varying number of cycles ahead of the read
  task automatic test_counter_carry_reads();
    logic [31:0] value;
    $display("counter reads around a carry");
    for (int offset = 0; offset < 6; offset++) begin
      wr_is(cnt_high(VERDICTS), 32'h0000_0001, 1'b0);
      wr_is(cnt_low(VERDICTS), 32'hFFFF_FFFF, 1'b0);
      step(CntSettle);
      fork
        begin
          set_event(VERDICTS);
          step();
          evt = '0;
        end
        begin
          step(offset);
          rd(cnt_low(VERDICTS), value);
          rd(cnt_high(VERDICTS), value);
        end
      join
      step(CntSettle);
      rd_is(cnt_low(VERDICTS), 32'h0000_0000);
      rd_is(cnt_high(VERDICTS), 32'h0000_0002);
    end
  endtask

  // An access that starts in reset is held, and one in the first cycle after
  // the reset completes with reset values
  task automatic test_held_access();
    $display("access held in reset");
    wr_is(CTRL, 32'h1, 1'b0);
    rst_n = 1'b0;
    step();
    paddr   = MISS_ACTION;
    pwrite  = 1'b1;
    pwdata  = 32'h0000_00A5;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    repeat (3) begin
      #7;
      check(pready === 1'b0, "pready low while in reset");
      check(shadow.miss_action === '0, "write ignored in reset");
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && pslverr === 1'b0, "held write completes after reset");
    pend_wr   = 1'b1;
    pend_addr = MISS_ACTION;
    pend_data = 32'h0000_00A5;
    step();
    psel    = 1'b0;
    penable = 1'b0;
    rd_is(MISS_ACTION, 32'h0000_00A5);
    rd_is(CTRL, 32'h0);

    // A read whose access phase is the first cycle out of reset
    rst_n   = 1'b0;
    paddr   = ROOT0_HI;
    pwrite  = 1'b0;
    pstrb   = 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    step();
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && pslverr === 1'b0 && prdata === 32'h40, "first access after reset");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    rd_is(MISS_ACTION, 32'h0);
    rd_is(STATUS, 32'h0);
  endtask

  // A reset with a row pending and during a commit's wait
  task automatic test_reset_in_update();
    $display("reset in mid-update");
    rule_random = 0;
    rule_delay = 100;
    old_live = 1'b1;
    write_rule(300, random_rule());
    paddr   = COMMIT;
    pwrite  = 1'b1;
    pwdata  = 32'h1;
    pstrb   = 4'hF;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    step(20);
    check(commit_req === 1'b1 && rule_wr_valid === 1'b1 && pready === 1'b0,
          "commit waits on a pending row");
    // The master is reset with the block and drops the access
    rst_n   = 1'b0;
    psel    = 1'b0;
    penable = 1'b0;
    step(2);
    rst_n = 1'b1;
    step();
    check(!rule_wr_valid && !commit_req && !mem_rule.exists(300), "reset drops the row and commit");
    rd_is(STATUS, 32'h0);
    rule_delay = 2;
    rule_random = 1;
    test_reset_values();
  endtask

  // Random accesses of every kind with events and pending rows
  task automatic test_random(input int n);
    logic [31:0] v;
    logic [11:0] a;
    logic [11:0] program_regs[$];
    bit stop = 0;
    $display("random accesses");
    program_regs = '{ID, CTRL, STATUS, QUOTA, MISS_ACTION, NON_IP_ACTION, UNPARSED_ACTION, ROOT0_LO,
                     ROOT0_HI, ROOT1_LO, ROOT1_HI, NODE_INDEX, RULE_SLOT};
    fork
      begin
        while (!stop) begin
          evt = random_evt(30);
          in_stall = ($urandom_range(3) == 0);
          old_live = ($urandom_range(7) == 0);
          step();
        end
      end
      begin
        repeat (n) begin
          case ($urandom_range(9))
            0: a = COMMIT;
            1: a = NODE_HI;
            2: a = RULE_WORD13;
            3: a = 12'($urandom_range(0, 12'h150)) & 12'hFFC;
            4: a = 12'($urandom);
            5: a = program_regs[$urandom_range(0, program_regs.size() - 1)];
            6: a = NODE_LO;
            default: a = word_addr($urandom_range(0, Words - 1));
          endcase
          v = $urandom;
          if ($urandom_range(3) == 0) v[6] = 1'b1;
          if (a == word_addr(8) && $urandom_range(1)) v[15:0] = 16'h4040;
          if (a == NODE_INDEX || a == RULE_SLOT) v = v & 32'h0007_07FF;
          if ($urandom_range(1) && !is_cnt(a)) begin
            wr(a, v, ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF);
          end else begin
            rd(a, v);
          end
        end
        stop = 1;
      end
    join
    evt = '0;
    in_stall = 1'b0;
    old_live = 1'b0;
    settle_rows();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    model_reset();
    // An access in the first cycle after the first reset
    paddr   = ID;
    psel    = 1'b1;
    step();
    penable = 1'b1;
    step(2);
    rst_n = 1'b1;
    #7;
    check(pready === 1'b1 && prdata === ID_VALUE && pslverr === 1'b0, "first access after power-up");
    step();
    psel    = 1'b0;
    penable = 1'b0;
    test_reset_values();
    test_fields();
    test_pslverr();
    test_node_checks();
    test_rule_checks();
    test_staging();
    test_pending_wait();
    test_commit();
    test_counters();
    test_held_access();
    test_random(1500);
    test_reset_in_update();
    step(5);
    test_counter_single_words();
    test_counter_edges();
    test_counter_carry_reads();
    $display("acl_regs: %0d passed, %0d failed, %0d commits, %0d node rows, %0d rule rows, longest wait %0d",
             n_pass, n_fail, n_commits, n_node_writes, n_rule_writes, hold_max_seen);
    if (n_fail != 0) $fatal(1, "ACL register unit test failed");
    $finish;
  end

endmodule
