// APB4 register file of the ACL: staged rows, program shadows, commit, status and counters.
`include "kt_assert.svh"

module kt_acl_regs
  import kt_pkg::*;
  import kt_acl_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4
  input  logic [KA_APB_ADDR_W-1:0] paddr_i,
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic [KT_APB_DATA_W-1:0] pwdata_i,
  input  logic [              3:0] pstrb_i,
  input  logic [              2:0] pprot_i,
  output logic [KT_APB_DATA_W-1:0] prdata_o,
  output logic                     pready_o,
  output logic                     pslverr_o,

  output logic port_mode_o,

  // Node rows
  output logic                          node_wr_valid_o,
  output logic     [    KA_LEVEL_W-1:0] node_wr_level_o,
  output logic     [KA_NODE_ADDR_W-1:0] node_wr_index_o,
  output ka_node_t                      node_wr_row_o,
  input  logic                          node_wr_done_i,

  // Rule rows
  output logic                     rule_wr_valid_o,
  output logic     [KA_SLOT_W-1:0] rule_wr_slot_o,
  output ka_rule_t                 rule_wr_row_o,
  input  logic                     rule_wr_done_i,

  // Program and commit
  output ka_program_t                shadow_o,
  output logic                       commit_req_o,
  input  logic                       commit_done_i,
  input  logic                       old_live_i,
  input  logic                       programmed_i,
  input  logic        [KA_GEN_W-1:0] generation_i,

  // Counter events
  input ka_evt_t evt_i,
  input logic    in_stall_i
);

  // ---------------------------------------------------------------------------
  // MAP
  // ---------------------------------------------------------------------------
  localparam int unsigned AddrW = KA_APB_ADDR_W;
  localparam int unsigned DataW = KT_APB_DATA_W;
  localparam int unsigned NodeHiW = KA_ROW_W - DataW;
  localparam int unsigned WordIdxW = $clog2(KA_RULE_WORDS);
  localparam int unsigned LastWordW = KA_RULE_W - DataW * (KA_RULE_WORDS - 1);
  localparam int unsigned LastWord = KA_RULE_WORDS - 1;
  localparam logic [KA_LEVEL_W-1:0] LevelLast = KA_LEVEL_W'(KA_LEVELS);
  localparam logic [3:0] StrbAll = 4'hF;

  // Rule words at 0x080 to 0x0B4
  localparam logic [AddrW-7:0] RuleWordPage = KA_REG_RULE_WORD[AddrW-1:6];

  localparam int unsigned CommitBit = 0;
  localparam int unsigned CtrlPortModeBit = 0;
  localparam int unsigned QuotaQ1Lsb = KA_QUOTA_W;
  localparam int unsigned IndexLevelLsb = KA_INDEX_LEVEL_LSB;

  if (DataW * (KA_RULE_WORDS - 1) >= KA_RULE_W || LastWordW > DataW) begin : g_bad_words
    $error("the rule row does not end in its last word");
  end

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                                      access;
  logic                                      wr_en;
  logic                                      hold;
  logic                                      refuse;
  logic                                      wr_try;

  logic                                      sel_id;
  logic                                      sel_ctrl;
  logic                                      sel_status;
  logic                                      sel_commit;
  logic                                      sel_quota;
  logic                                      sel_miss;
  logic                                      sel_non_ip;
  logic                                      sel_unparsed;
  logic      [      KA_TREES-1:0]            sel_root_lo;
  logic      [      KA_TREES-1:0]            sel_root_hi;
  logic                                      sel_node_index;
  logic                                      sel_node_lo;
  logic                                      sel_node_hi;
  logic                                      sel_rule_slot;
  logic                                      sel_rule_word;
  logic                                      sel_rule_last;
  logic      [      WordIdxW-1:0]            word_idx;
  logic                                      mapped;
  logic                                      read_only;

  logic                                      port_mode_q;
  ka_quota_t                                 quota_q;
  logic      [   KA_ACTION_W-1:0]            miss_action_q;
  logic      [   KA_ACTION_W-1:0]            non_ip_action_q;
  logic      [   KA_ACTION_W-1:0]            unparsed_action_q;
  logic      [         DataW-1:0]            root_lo_q         [KA_TREES];
  ka_node_t                                  root_q            [KA_TREES];

  logic      [    KA_LEVEL_W-1:0]            node_level_q;
  logic      [KA_NODE_ADDR_W-1:0]            node_index_q;
  logic      [         DataW-1:0]            node_lo_q;
  logic      [       NodeHiW-1:0]            node_hi_q;
  logic      [     KA_SLOT_W-1:0]            rule_slot_q;
  logic      [ KA_RULE_WORDS-2:0][DataW-1:0] rule_word_q;
  logic      [     LastWordW-1:0]            rule_last_q;

  logic                                      node_pend_q;
  logic      [    KA_LEVEL_W-1:0]            node_pend_level_q;
  logic      [KA_NODE_ADDR_W-1:0]            node_pend_index_q;
  ka_node_t                                  node_pend_row_q;
  logic                                      rule_pend_q;
  logic      [     KA_SLOT_W-1:0]            rule_pend_slot_q;
  ka_rule_t                                  rule_pend_row_q;

  logic                                      commit_req_q;

  ka_node_t                                  node_new;
  ka_node_t                                  root_new;
  ka_rule_t                                  rule_new;
  logic                                      quota_err;
  logic                                      index_err;
  logic                                      slot_err;
  logic                                      node_err;
  logic                                      root_err;
  logic                                      rule_err;
  logic                                      node_last;
  logic                                      rule_last;
  logic                                      commit_go;

  ka_evt_t                                   evt_q;
  logic                                      in_stall_q;
  logic      [   KA_COUNTERS-1:0][      0:0] cnt_add;

  logic      [         DataW-1:0]            rdata;

  // ---------------------------------------------------------------------------
  // APB ACCESS
  // ---------------------------------------------------------------------------
  kt_apb_completer #(
      .NumCounters(KA_COUNTERS),
      .CntAddW    (1),
      .CntBase    (KA_REG_COUNTER),
      .HoldMax    (KA_WAIT_MAX)
  ) u_apb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .paddr_i     (paddr_i),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .hold_i      (hold),
    .mapped_i    (mapped),
    .read_only_i (read_only),
    .write_only_i(1'b0),
    .refuse_i    (refuse),
    .rdata_i     (rdata),
    .access_o    (access),
    .wr_en_o     (wr_en),
    .rd_en_o     (),
    .cnt_add_i   (cnt_add)
  );

  // ADDRESS DECODE
  assign word_idx = paddr_i[WordIdxW+1:2];

  always_comb begin
    sel_id = (paddr_i == KA_REG_ID);
    sel_ctrl = (paddr_i == KA_REG_CTRL);
    sel_status = (paddr_i == KA_REG_STATUS);
    sel_commit = (paddr_i == KA_REG_COMMIT);
    sel_quota = (paddr_i == KA_REG_QUOTA);
    sel_miss = (paddr_i == KA_REG_MISS_ACTION);
    sel_non_ip = (paddr_i == KA_REG_NON_IP_ACTION);
    sel_unparsed = (paddr_i == KA_REG_UNPARSED_ACTION);
    sel_root_lo[0] = (paddr_i == KA_REG_ROOT0_LO);
    sel_root_hi[0] = (paddr_i == KA_REG_ROOT0_HI);
    sel_root_lo[1] = (paddr_i == KA_REG_ROOT1_LO);
    sel_root_hi[1] = (paddr_i == KA_REG_ROOT1_HI);
    sel_node_index = (paddr_i == KA_REG_NODE_INDEX);
    sel_node_lo = (paddr_i == KA_REG_NODE_LO);
    sel_node_hi = (paddr_i == KA_REG_NODE_HI);
    sel_rule_slot = (paddr_i == KA_REG_RULE_SLOT);
    sel_rule_word  = (paddr_i[AddrW-1:6] == RuleWordPage) && (paddr_i[1:0] == 2'b00)
        && (32'(word_idx) < KA_RULE_WORDS);
    sel_rule_last = sel_rule_word && (word_idx == WordIdxW'(LastWord));

    mapped = sel_id || sel_ctrl || sel_status || sel_commit || sel_quota || sel_miss
        || sel_non_ip || sel_unparsed || (sel_root_lo != '0) || (sel_root_hi != '0)
        || sel_node_index || sel_node_lo || sel_node_hi || sel_rule_slot || sel_rule_word;
    read_only = sel_id || sel_status;
  end

  // ---------------------------------------------------------------------------
  // WRITE CHECKS
  // ---------------------------------------------------------------------------
  // The last words are checked against the staged rest of their row, so the
  // access cycle holds only field compares on registers and one bit of pwdata.
  assign node_new = ka_node_t'({pwdata_i[NodeHiW-1:0], node_lo_q});
  assign rule_new = ka_rule_t'({pwdata_i[LastWordW-1:0], rule_word_q});

  always_comb begin
    root_new = node_new;
    for (int t = 0; t < KA_TREES; t++) begin
      if (sel_root_hi[t]) begin
        root_new = ka_node_t'({pwdata_i[NodeHiW-1:0], root_lo_q[t]});
      end
    end
  end

  assign quota_err = (32'(pwdata_i[QuotaQ1Lsb+:KA_QUOTA_W]) + 32'(pwdata_i[KA_QUOTA_W-1:0]))
      > KA_LEAF_SLOTS;
  assign index_err = (pwdata_i[IndexLevelLsb+:KA_LEVEL_W] == '0)
      || (pwdata_i[KA_INDEX_W-1:KA_NODE_ADDR_W] != '0);
  assign slot_err = (pwdata_i[KA_INDEX_W-1:KA_SLOT_W] != '0);
  assign node_err = !node_new.is_leaf && ((node_level_q == LevelLast) || !ka_inner_legal(
      node_new.body.inner.chunk,
      node_new.body.inner.shift,
      node_new.body.inner.width,
      node_new.body.inner.base
  ));
  assign root_err = !root_new.is_leaf && !ka_inner_legal(
      root_new.body.inner.chunk,
      root_new.body.inner.shift,
      root_new.body.inner.width,
      root_new.body.inner.base
  );
  assign rule_err = (32'(rule_new.slen) > KA_PREFIX_LEN_MAX)
      || (32'(rule_new.dlen) > KA_PREFIX_LEN_MAX);

  assign refuse = pwrite_i && ((sel_quota && quota_err) || (sel_node_index && index_err)
      || (sel_rule_slot && slot_err) || (sel_node_hi && node_err)
      || ((sel_root_hi != '0) && root_err) || (sel_rule_last && rule_err));

  // ---------------------------------------------------------------------------
  // WAITS
  // ---------------------------------------------------------------------------
  // Only a write that will be accepted may wait, so a refused last word or
  // COMMIT gets its PSLVERR at once.
  assign wr_try = psel_i && penable_i && pwrite_i && (pstrb_i == StrbAll) && !refuse;
  assign node_last = wr_try && sel_node_hi;
  assign rule_last = wr_try && sel_rule_last;
  assign commit_go = wr_try && sel_commit && pwdata_i[CommitBit];

  // A last word ends in the cycle that its pending row is written, and takes
  // the register at the same edge
  assign hold = (node_last && node_pend_q && !node_wr_done_i)
      || (rule_last && rule_pend_q && !rule_wr_done_i)
      || (commit_go && !(commit_req_q && commit_done_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_req_q <= 1'b0;
    end else if (commit_req_q && commit_done_i) begin
      commit_req_q <= 1'b0;
    end else if (commit_go) begin
      commit_req_q <= 1'b1;
    end
  end

  assign commit_req_o = commit_req_q;

  // ---------------------------------------------------------------------------
  // CONTROL AND PROGRAM SHADOWS
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_mode_q       <= 1'b0;
      quota_q           <= '0;
      miss_action_q     <= '0;
      non_ip_action_q   <= '0;
      unparsed_action_q <= '0;
      for (int t = 0; t < KA_TREES; t++) begin
        root_lo_q[t] <= '0;
        root_q[t]    <= KA_EMPTY_LEAF;
      end
    end else if (wr_en) begin
      if (sel_ctrl) begin
        port_mode_q <= pwdata_i[CtrlPortModeBit];
      end
      if (sel_quota) begin
        quota_q <= pwdata_i[$bits(ka_quota_t)-1:0];
      end
      if (sel_miss) begin
        miss_action_q <= pwdata_i[KA_ACTION_W-1:0];
      end
      if (sel_non_ip) begin
        non_ip_action_q <= pwdata_i[KA_ACTION_W-1:0];
      end
      if (sel_unparsed) begin
        unparsed_action_q <= pwdata_i[KA_ACTION_W-1:0];
      end
      for (int t = 0; t < KA_TREES; t++) begin
        if (sel_root_lo[t]) begin
          root_lo_q[t] <= pwdata_i;
        end
        if (sel_root_hi[t]) begin
          root_q[t] <= root_new;
        end
      end
    end
  end

  assign port_mode_o = port_mode_q;

  always_comb begin
    shadow_o                 = KA_PROGRAM_RESET;
    shadow_o.root0           = root_q[0];
    shadow_o.root1           = root_q[1];
    shadow_o.quota           = quota_q;
    shadow_o.miss_action     = miss_action_q;
    shadow_o.non_ip_action   = non_ip_action_q;
    shadow_o.unparsed_action = unparsed_action_q;
  end

  // ---------------------------------------------------------------------------
  // ROW STAGING
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_level_q <= KA_LEVEL_W'(1);
      node_index_q <= '0;
      node_lo_q    <= '0;
      node_hi_q    <= '0;
      rule_slot_q  <= '0;
      rule_word_q  <= '0;
      rule_last_q  <= '0;
    end else if (wr_en) begin
      if (sel_node_index) begin
        node_level_q <= pwdata_i[IndexLevelLsb+:KA_LEVEL_W];
        node_index_q <= pwdata_i[KA_NODE_ADDR_W-1:0];
      end
      if (sel_node_lo) begin
        node_lo_q <= pwdata_i;
      end
      if (sel_node_hi) begin
        node_hi_q <= pwdata_i[NodeHiW-1:0];
      end
      if (sel_rule_slot) begin
        rule_slot_q <= pwdata_i[KA_SLOT_W-1:0];
      end
      for (int w = 0; w < LastWord; w++) begin
        if (sel_rule_word && (word_idx == WordIdxW'(w))) begin
          rule_word_q[w] <= pwdata_i;
        end
      end
      if (sel_rule_last) begin
        rule_last_q <= pwdata_i[LastWordW-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PENDING ROWS
  // ---------------------------------------------------------------------------
  // The row registers need no reset, because nothing reads them while their
  // valid bit is clear.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_pend_q <= 1'b0;
      rule_pend_q <= 1'b0;
    end else begin
      if (wr_en && sel_node_hi) begin
        node_pend_q <= 1'b1;
      end else if (node_wr_done_i) begin
        node_pend_q <= 1'b0;
      end
      if (wr_en && sel_rule_last) begin
        rule_pend_q <= 1'b1;
      end else if (rule_wr_done_i) begin
        rule_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en && sel_node_hi) begin
      node_pend_level_q <= node_level_q;
      node_pend_index_q <= node_index_q;
      node_pend_row_q   <= node_new;
    end
    if (wr_en && sel_rule_last) begin
      rule_pend_slot_q <= rule_slot_q;
      rule_pend_row_q  <= rule_new;
    end
  end

  assign node_wr_valid_o = node_pend_q;
  assign node_wr_level_o = node_pend_level_q;
  assign node_wr_index_o = node_pend_index_q;
  assign node_wr_row_o   = node_pend_row_q;
  assign rule_wr_valid_o = rule_pend_q;
  assign rule_wr_slot_o  = rule_pend_slot_q;
  assign rule_wr_row_o   = rule_pend_row_q;

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  // Events are registered once before they are counted
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q      <= '0;
      in_stall_q <= 1'b0;
    end else begin
      evt_q      <= evt_i;
      in_stall_q <= in_stall_i;
    end
  end

  always_comb begin
    cnt_add                      = '0;
    cnt_add[KA_CNT_VERDICTS]     = evt_q.verdict;
    cnt_add[KA_CNT_HITS]         = evt_q.hit;
    cnt_add[KA_CNT_MISSES]       = evt_q.miss;
    cnt_add[KA_CNT_NON_IP]       = evt_q.non_ip;
    cnt_add[KA_CNT_UNPARSED]     = evt_q.unparsed;
    cnt_add[KA_CNT_NODE_ERRORS]  = evt_q.node_error;
    cnt_add[KA_CNT_IN_STALLS]    = in_stall_q;
    cnt_add[KA_CNT_FORCED_SLOTS] = evt_q.forced_slot;
    cnt_add[KA_CNT_COMMITS]      = evt_q.commit;
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (sel_id) begin
      rdata = DataW'(KA_ID_VALUE);
    end
    if (sel_ctrl) begin
      rdata[CtrlPortModeBit] = port_mode_q;
    end
    if (sel_status) begin
      rdata[KA_STATUS_OLD_LIVE]          = old_live_i;
      rdata[KA_STATUS_PROGRAMMED]        = programmed_i;
      rdata[KA_STATUS_NODE_PENDING]      = node_pend_q;
      rdata[KA_STATUS_RULE_PENDING]      = rule_pend_q;
      rdata[KA_STATUS_GEN_LSB+:KA_GEN_W] = generation_i;
    end
    if (sel_quota) begin
      rdata[$bits(ka_quota_t)-1:0] = quota_q;
    end
    if (sel_miss) begin
      rdata[KA_ACTION_W-1:0] = miss_action_q;
    end
    if (sel_non_ip) begin
      rdata[KA_ACTION_W-1:0] = non_ip_action_q;
    end
    if (sel_unparsed) begin
      rdata[KA_ACTION_W-1:0] = unparsed_action_q;
    end
    for (int t = 0; t < KA_TREES; t++) begin
      if (sel_root_lo[t]) begin
        rdata = root_lo_q[t];
      end
      if (sel_root_hi[t]) begin
        rdata[NodeHiW-1:0] = root_q[t][KA_ROW_W-1:DataW];
      end
    end
    if (sel_node_index) begin
      rdata[IndexLevelLsb+:KA_LEVEL_W] = node_level_q;
      rdata[KA_NODE_ADDR_W-1:0]        = node_index_q;
    end
    if (sel_node_lo) begin
      rdata = node_lo_q;
    end
    if (sel_node_hi) begin
      rdata[NodeHiW-1:0] = node_hi_q;
    end
    if (sel_rule_slot) begin
      rdata[KA_SLOT_W-1:0] = rule_slot_q;
    end
    for (int w = 0; w < LastWord; w++) begin
      if (sel_rule_word && (word_idx == WordIdxW'(w))) begin
        rdata = rule_word_q[w];
      end
    end
    if (sel_rule_last) begin
      rdata[LastWordW-1:0] = rule_last_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(node_done_pending, node_wr_done_i |-> node_pend_q)
  `KT_ASSERT(rule_done_pending, rule_wr_done_i |-> rule_pend_q)
  `KT_ASSERT(commit_done_requested, commit_done_i |-> commit_req_q)

  // A commit request lives exactly as long as its held access phase
  `KT_ASSERT(commit_req_held, commit_req_q |-> psel_i && penable_i && pwrite_i && sel_commit)
  `KT_ASSERT(commit_ends_access, commit_req_q && commit_done_i |-> access)

  // Only checked rows reach the memories, and only checked roots the program
  `KT_ASSERT_ALWAYS(
      node_pending_legal,
      !node_pend_q || (node_pend_level_q != '0) && (node_pend_row_q.is_leaf || (node_pend_level_q != LevelLast) && ka_inner_legal(
      node_pend_row_q.body.inner.chunk, node_pend_row_q.body.inner.shift,
      node_pend_row_q.body.inner.width, node_pend_row_q.body.inner.base)))
  `KT_ASSERT_ALWAYS(
      rule_pending_legal,
      !rule_pend_q || (32'(rule_pend_row_q.slen) <= KA_PREFIX_LEN_MAX) && (32'(rule_pend_row_q.dlen) <= KA_PREFIX_LEN_MAX))
  `KT_ASSERT_ALWAYS(quota_legal, 32'(quota_q.q0) + 32'(quota_q.q1) <= KA_LEAF_SLOTS)
  `KT_ASSERT_KNOWN(pending_known, {node_pend_q, rule_pend_q, commit_req_q})
  `KT_ASSERT(node_pending_row_known, node_pend_q |-> !$isunknown
                                     ({node_pend_level_q, node_pend_index_q, node_pend_row_q}))
  `KT_ASSERT(rule_pending_row_known, rule_pend_q |-> !$isunknown
                                     ({rule_pend_slot_q, rule_pend_row_q}))

  `KT_COVER(node_last_waits, node_last && node_pend_q && !node_wr_done_i)
  `KT_COVER(node_last_on_done, access && node_last && node_pend_q && node_wr_done_i)
  `KT_COVER(rule_last_waits, rule_last && rule_pend_q && !rule_wr_done_i)
  `KT_COVER(commit_waits_old_live, commit_req_q && old_live_i)
  `KT_COVER(commit_waits_rule, commit_req_q && rule_pend_q)
  `KT_COVER(
      last_word_refused_full,
      access && pwrite_i && refuse && (sel_node_hi && node_pend_q || sel_rule_last && rule_pend_q))

endmodule
