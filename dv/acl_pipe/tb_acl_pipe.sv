// Unit testbench of the ACL lookup pipeline against a reference walk.
`include "kt_assert.svh"

module tb;
  import kt_pkg::*;
  import kt_acl_pkg::*;

  localparam int Levels = 7;
  localparam int Nodes = 2048;
  localparam int Slots = 2048;
  localparam int Half = 1024;  // programs alternate between the halves of each memory
  localparam int IssueToVerdictMax = 25;  // specification budget, issue to m_avd
  localparam int NodeLandMax = 3;
  localparam int RuleLandMax = 216;
  localparam int CommitWaitMax = 224;
  localparam int AdmitLimit = 4;  // keys queued before the key unit stops first beats

  typedef struct {
    kt_full_key_t   key;
    kt_frame_kind_e kind;
  } key_t;

  typedef struct {
    logic [63:0] avd;
    longint      issue_cycle;
    bit          timed;  // m_avd was ready from issue on
  } expect_t;

  typedef struct {
    int       level;
    int       index;
    ka_node_t row;
  } node_write_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                clk;
  logic                                rst_n;
  logic                                key_valid;
  logic                                key_ready;
  kt_full_key_t                        key;
  kt_frame_kind_e                      kind;
  logic                                credit;
  logic                                reserve;
  logic                                force_slot;
  logic           [    KA_PHASE_W-1:0] phase;
  logic                                node_wr_valid;
  logic           [    KA_LEVEL_W-1:0] node_wr_level;
  logic           [KA_NODE_ADDR_W-1:0] node_wr_index;
  ka_node_t                            node_wr_row;
  logic                                node_wr_done;
  logic                                rule_wr_valid;
  logic           [     KA_SLOT_W-1:0] rule_wr_slot;
  ka_rule_t                            rule_wr_row;
  logic                                rule_wr_done;
  ka_program_t                         shadow;
  logic                                commit_req;
  logic                                commit_done;
  logic                                old_live;
  logic                                programmed;
  logic           [      KA_GEN_W-1:0] generation;
  logic                                res_valid;
  ka_walk_res_t                        res;
  logic                                push;
  ka_avd_t                             avd;
  logic           [      KA_AVD_W-1:0] m_avd_tdata;
  logic                                m_avd_tvalid;
  logic                                m_avd_tready;
  ka_evt_t evt_walk, evt_match, evt_out;

  kt_acl_walk u_walk (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .key_valid_i    (key_valid),
    .key_ready_o    (key_ready),
    .key_i          (key),
    .kind_i         (kind),
    .credit_i       (credit),
    .reserve_o      (reserve),
    .force_slot_i   (force_slot),
    .phase_o        (phase),
    .node_wr_valid_i(node_wr_valid),
    .node_wr_level_i(node_wr_level),
    .node_wr_index_i(node_wr_index),
    .node_wr_row_i  (node_wr_row),
    .node_wr_done_o (node_wr_done),
    .shadow_i       (shadow),
    .commit_req_i   (commit_req),
    .rule_wr_valid_i(rule_wr_valid),
    .commit_done_o  (commit_done),
    .old_live_o     (old_live),
    .programmed_o   (programmed),
    .generation_o   (generation),
    .res_valid_o    (res_valid),
    .res_o          (res),
    .evt_o          (evt_walk)
  );

  kt_acl_match u_match (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .phase_i        (phase),
    .res_valid_i    (res_valid),
    .res_i          (res),
    .rule_wr_valid_i(rule_wr_valid),
    .rule_wr_slot_i (rule_wr_slot),
    .rule_wr_row_i  (rule_wr_row),
    .rule_wr_done_o (rule_wr_done),
    .force_slot_o   (force_slot),
    .push_o         (push),
    .avd_o          (avd),
    .evt_o          (evt_match)
  );

  kt_acl_out u_out (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .credit_o      (credit),
    .reserve_i     (reserve),
    .push_i        (push),
    .avd_i         (avd),
    .m_avd_tdata_o (m_avd_tdata),
    .m_avd_tvalid_o(m_avd_tvalid),
    .m_avd_tready_i(m_avd_tready),
    .evt_o         (evt_out)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // REFERENCE STATE
  // ---------------------------------------------------------------------------
  ka_node_t    node_mem     [1:Levels] [Nodes];
  ka_rule_t    rule_mem     [  Slots];
  ka_program_t committed;
  ka_program_t shadow_model;
  int          commits;
  bit          is_programmed;

  // Rules of the live program, for aiming keys
  ka_rule_t    aim_rules    [    $];

  key_t        key_q        [    $];
  expect_t     expect_q     [    $];

  int          errors;
  int          checked;
  int          hits_seen;
  int          errors_seen;
  int          non_ip_seen;
  int          unparsed_seen;
  int          unprog_seen;
  int          forced_seen;
  int          tie_seen;
  int          commit_issue_seen;  // keys issued at a commit's boundary
  int          old_live_seen;  // cycles with OLD_LIVE expected set
  int          max_latency;
  int          max_queue;
  int          issue_stalls;
  int          head_wait;
  int          max_rule_land;
  int          max_node_land;
  int          max_commit_wait;
  longint      cycle;

  // Traffic controls
  int          key_mode;  // 0 none, 1 random, 2 one per slot, 3 148.8 Mpps
  int          key_percent;
  int          ready_percent;
  bit          aim_keys;
  bit          ip_only;  // every key needs its full quota of rule reads
  int          rate_acc;
  bit          measure_stalls;
  bit          all_ready_since_issue;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE LOOKUP
  // ---------------------------------------------------------------------------
  function automatic logic [15:0] chunk_of(kt_full_key_t k, int c);
    logic [303:0] bits;
    bits = k;
    return bits[16*(18-c)+:16];
  endfunction

  // Internal node rules of the specification
  function automatic bit node_legal(ka_node_t n, int level);
    int chunk_sel, shift, width, base;
    chunk_sel = n[24:20];
    width = n[15:12];
    shift = n[19:16];
    base = n[10:0];
    if (level == 7) return 0;
    if (chunk_sel > 18) return 0;
    if (width < 1 || width > 11) return 0;
    if (shift + width > 16) return 0;
    if (base % (1 << width) != 0) return 0;
    return 1;
  endfunction

  // Walks one tree; returns the leaf's slots and count, or sets error
  function automatic void ref_walk(kt_full_key_t k, ka_node_t root, int quota, output int count,
                                   output int slot[3], output bit error);
    ka_node_t n;
    int level;
    n = root;
    level = 0;
    error = 0;
    count = 0;
    slot = '{0, 0, 0};
    forever begin
      if (n[38]) begin
        if (n[34:33] > quota) begin
          error = 1;
        end else begin
          count = n[34:33];
          slot[0] = n[10:0];
          slot[1] = n[21:11];
          slot[2] = n[32:22];
        end
        return;
      end
      if (!node_legal(n, level)) begin
        error = 1;
        return;
      end
      begin
        int width, shift, base, bits;
        width = n[15:12];
        shift = n[19:16];
        base = n[10:0];
        bits = (chunk_of(k, n[24:20]) >> shift) & ((1 << width) - 1);
        level++;
        n = node_mem[level][base|bits];
      end
    end
  endfunction

  function automatic bit prefix_match(logic [127:0] a, logic [127:0] v, int len);
    if (len > 128) len = 128;
    for (int i = 0; i < len; i++) begin
      if (a[127-i] != v[127-i]) return 0;
    end
    return 1;
  endfunction

  function automatic bit rule_match(kt_full_key_t k, ka_rule_t r);
    bit full;
    if (!r.versions[k.ipv6]) return 0;
    if (!prefix_match(k.saddr, r.saddr, r.slen)) return 0;
    if (!prefix_match(k.daddr, r.daddr, r.dlen)) return 0;
    if (!r.proto_any && r.proto != k.proto) return 0;
    if (k.sport < r.sport_lo || k.sport > r.sport_hi) return 0;
    if (k.dport < r.dport_lo || k.dport > r.dport_hi) return 0;
    full = r.sport_lo == 0 && r.sport_hi == 16'hffff && r.dport_lo == 0 && r.dport_hi == 16'hffff;
    if (!full && k.l4_state != KT_L4_PRESENT) return 0;
    if (!r.port_mask[k.port]) return 0;
    if (k.l4_state > 2 || !r.l4_states[k.l4_state]) return 0;
    return 1;
  endfunction

  function automatic logic [63:0] ref_verdict(key_t item, ka_program_t p, int gen, bit unprog);
    logic [63:0] v;
    int count0, count1;
    int slot0[3], slot1[3];
    bit error0, error1;
    bit hit;
    int best_priority, best_id, best_action, matched;
    v = '0;
    v[31:24] = gen[7:0];
    v[35] = unprog;
    v[41:40] = item.key.port;
    if (item.kind == KT_FRAME_NON_IP) begin
      v[33] = 1;
      v[23:16] = p.non_ip_action;
      return v;
    end
    if (item.kind == KT_FRAME_UNPARSED) begin
      v[34] = 1;
      v[23:16] = p.unparsed_action;
      return v;
    end
    v[38:37] = item.key.l4_state;
    v[39] = item.key.ipv6;
    ref_walk(item.key, p.root0, p.quota.q0, count0, slot0, error0);
    ref_walk(item.key, p.root1, p.quota.q1, count1, slot1, error1);
    hit = 0;
    matched = 0;
    best_priority = 0;
    best_id = 0;
    best_action = 0;
    for (int c = 0; c < count0 + count1; c++) begin
      ka_rule_t r;
      r = rule_mem[c<count0?slot0[c] : slot1[c-count0]];
      if (rule_match(item.key, r)) begin
        matched++;
        if (hit && r.rule_priority == best_priority && r.rule_id != best_id) tie_seen++;
        if (!hit || r.rule_priority < best_priority) begin
          hit = 1;
          best_priority = r.rule_priority;
          best_id = r.rule_id;
          best_action = r.action;
        end
      end
    end
    v[36] = error0 || error1;
    v[32] = hit;
    v[15:0] = hit ? best_id[15:0] : 16'h0;
    v[23:16] = hit ? best_action[7:0] : p.miss_action;
    return v;
  endfunction

  // ---------------------------------------------------------------------------
  // MONITOR
  // ---------------------------------------------------------------------------
  // Issue cycle and generation of recent keys, for OLD_LIVE
  longint recent_cycle[$];
  int     recent_gen  [$];

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // Status as it stood in the cycle that ends here
      begin
        bit old_expected;
        old_expected = 0;
        foreach (recent_cycle[i]) begin
          if (recent_gen[i] < commits && cycle - recent_cycle[i] >= 1 &&
              cycle - recent_cycle[i] <= KA_LAST_READ) begin
            old_expected = 1;
          end
        end
        if (old_live !== old_expected) fail($sformatf("OLD_LIVE %b, expected %b", old_live,
                                                      old_expected));
        if (generation !== 8'(commits)) fail($sformatf("generation %0d, expected %0d",
                                                       generation, commits % 256));
        if (programmed !== is_programmed) fail("PROGRAMMED wrong");
        old_live_seen += old_expected;
      end

      if (commit_done) begin
        commits++;
        committed = shadow_model;
        is_programmed = 1;
      end

      if (evt_match.forced_slot) forced_seen++;

      if (key_valid && !key_ready) begin
        head_wait++;
        if (head_wait == KA_SLOT && measure_stalls) issue_stalls++;
      end else begin
        head_wait = 0;
      end

      if (key_valid && key_ready) begin
        expect_t e;
        key_t item;
        item = key_q.pop_front();
        e.avd = ref_verdict(item, committed, commits, !is_programmed);
        e.issue_cycle = cycle;
        e.timed = 1;
        expect_q.push_back(e);
        recent_cycle.push_back(cycle);
        recent_gen.push_back(commits);
        if (recent_cycle.size() > KA_IDS) begin
          void'(recent_cycle.pop_front());
          void'(recent_gen.pop_front());
        end
        if (item.kind == KT_FRAME_NON_IP) non_ip_seen++;
        if (item.kind == KT_FRAME_UNPARSED) unparsed_seen++;
        if (!is_programmed) unprog_seen++;
        if (commit_done) commit_issue_seen++;
      end

      if (!m_avd_tready) begin
        foreach (expect_q[i]) expect_q[i].timed = 0;
      end

      if (m_avd_tvalid && m_avd_tready) begin
        if (expect_q.size() == 0) begin
          fail("verdict without a key");
        end else begin
          expect_t e;
          int latency;
          e = expect_q.pop_front();
          checked++;
          if (m_avd_tdata !== e.avd) begin
            fail($sformatf("verdict %016h, expected %016h", m_avd_tdata, e.avd));
          end
          if (e.avd[32]) hits_seen++;
          if (e.avd[36]) errors_seen++;
          latency = int'(cycle - e.issue_cycle);
          if (e.timed && latency > max_latency) max_latency = latency;
          if (e.timed && latency > IssueToVerdictMax) begin
            fail($sformatf("issue to verdict %0d cycles", latency));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // KEY SOURCE AND VERDICT SINK
  // ---------------------------------------------------------------------------
  function automatic logic [127:0] near_prefix(logic [127:0] value, int len, bit v6);
    logic [127:0] a;
    int l;
    l = len > 128 ? 128 : len;
    a = v6 ? {$urandom, $urandom, $urandom, $urandom} : {96'h0, 32'($urandom)};
    for (int i = 0; i < l; i++) a[127-i] = value[127-i];
    // Just outside the prefix now and then
    if (l > 0 && $urandom_range(0, 7) == 0) a[128-l] = ~a[128-l];
    return a;
  endfunction

  function automatic logic [15:0] near_range(logic [15:0] lo, logic [15:0] hi);
    case ($urandom_range(0, 5))
      0: return lo - 1'b1;
      1: return lo;
      2: return hi;
      3: return hi + 1'b1;
      4: return 16'($urandom);
      default: return (lo <= hi) ? 16'(lo + $urandom_range(0, hi - lo)) : lo;
    endcase
  endfunction

  function automatic key_t make_key();
    key_t item;
    int pick;
    item.key = '0;
    item.key.port = 2'($urandom);
    pick = ip_only ? 99 : $urandom_range(0, 99);
    if (pick < 4) begin
      item.kind = KT_FRAME_NON_IP;
      return item;
    end
    if (pick < 8) begin
      item.kind = KT_FRAME_UNPARSED;
      return item;
    end
    item.kind = KT_FRAME_IP;
    item.key.l4_state = kt_l4_state_e'($urandom_range(0, 9) < 8 ? 0 : $urandom_range(1, 2));
    if (aim_keys && aim_rules.size() > 0) begin
      ka_rule_t r;
      r = aim_rules[$urandom_range(0, aim_rules.size() - 1)];
      item.key.ipv6 = r.versions == 2'b10 ? 1'b1 : r.versions == 2'b01 ? 1'b0 : 1'($urandom);
      item.key.saddr = near_prefix(r.saddr, r.slen, item.key.ipv6);
      item.key.daddr = near_prefix(r.daddr, r.dlen, item.key.ipv6);
      item.key.proto = $urandom_range(0, 3) == 0 ? 8'($urandom) : r.proto;
      if (item.key.l4_state == KT_L4_PRESENT) begin
        item.key.sport = near_range(r.sport_lo, r.sport_hi);
        item.key.dport = near_range(r.dport_lo, r.dport_hi);
      end
    end else begin
      item.key.ipv6 = 1'($urandom);
      item.key.saddr = item.key.ipv6 ? {$urandom, $urandom, $urandom, $urandom} : 128'($urandom);
      item.key.daddr = item.key.ipv6 ? {$urandom, $urandom, $urandom, $urandom} : 128'($urandom);
      item.key.proto = 8'($urandom_range(0, 3) == 0 ? 17 : 6);
      if (item.key.l4_state == KT_L4_PRESENT) begin
        item.key.sport = 16'($urandom);
        item.key.dport = 16'($urandom);
      end
    end
    return item;
  endfunction

  always @(negedge clk) begin
    bit push_key;
    push_key = 0;
    if (rst_n) begin
      case (key_mode)
        1: push_key = $urandom_range(0, 99) < key_percent;
        2: push_key = (cycle % KA_SLOT) == 0;
        3: begin
          // 148.8 million keys a second on a 480 MHz clock
          rate_acc += 1488;
          if (rate_acc >= 4800) begin
            rate_acc -= 4800;
            push_key = 1;
          end
        end
        default: ;
      endcase
    end
    if (push_key) begin
      if (key_q.size() >= AdmitLimit && key_mode == 3) begin
        fail("key queue at the admission limit at line rate");
      end
      key_q.push_back(make_key());
    end
    if (key_q.size() > max_queue && key_mode >= 2) max_queue = key_q.size();
    key_valid = key_q.size() > 0;
    if (key_valid) begin
      key  = key_q[0].key;
      kind = key_q[0].kind;
    end
    m_avd_tready = $urandom_range(0, 99) < ready_percent;
  end

  // ---------------------------------------------------------------------------
  // ROW WRITES AND COMMIT
  // ---------------------------------------------------------------------------
  task automatic write_node(int level, int index, ka_node_t row);
    longint start;
    @(negedge clk);
    node_wr_valid = 1;
    node_wr_level = KA_LEVEL_W'(level);
    node_wr_index = KA_NODE_ADDR_W'(index);
    node_wr_row   = row;
    node_mem[level][index] = row;
    start = cycle;
    do @(posedge clk); while (!node_wr_done);
    if (int'(cycle - start) + 1 > max_node_land) max_node_land = int'(cycle - start) + 1;
    if (int'(cycle - start) + 1 > NodeLandMax) fail("node row landed late");
    @(negedge clk);
    node_wr_valid = 0;
  endtask

  // The rule writer returns once the row is pending, as the last APB word does
  bit rule_busy;

  task automatic write_rule(int slot, ka_rule_t row);
    while (rule_busy) @(negedge clk);
    @(negedge clk);
    rule_busy = 1;
    rule_wr_valid = 1;
    rule_wr_slot = KA_SLOT_W'(slot);
    rule_wr_row = row;
    rule_mem[slot] = row;
    fork
      begin
        longint start;
        start = cycle;
        // A reset drops the pending row
        do @(posedge clk); while (!rule_wr_done && rst_n);
        if (rst_n && int'(cycle - start) + 1 > max_rule_land) begin
          max_rule_land = int'(cycle - start) + 1;
        end
        if (rst_n && int'(cycle - start) + 1 > RuleLandMax) fail("rule row landed late");
        @(negedge clk);
        rule_wr_valid = 0;
        rule_busy = 0;
      end
    join_none
  endtask

  task automatic commit(ka_program_t next);
    longint start;
    @(negedge clk);
    shadow = next;
    shadow_model = next;
    commit_req = 1;
    start = cycle;
    do @(posedge clk); while (!commit_done);
    if (int'(cycle - start) + 1 > max_commit_wait) max_commit_wait = int'(cycle - start) + 1;
    if (int'(cycle - start) + 1 > CommitWaitMax) fail("commit waited too long");
    @(negedge clk);
    commit_req = 0;
  endtask

  task automatic wait_old_clear();
    @(negedge clk);
    while (old_live) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // PROGRAM GENERATION
  // ---------------------------------------------------------------------------
  node_write_t node_plan[$];
  int          next_free  [1:Levels];
  int          region;
  int          rule_slots [$];
  int          illegal_percent;
  int          leaf_percent;
  int          max_width;
  bit          deep;

  function automatic ka_rule_t random_rule(int id);
    ka_rule_t r;
    bit v6;
    r = '0;
    v6 = 1'($urandom);
    r.versions = $urandom_range(0, 9) == 0 ? 2'b11 : (v6 ? 2'b10 : 2'b01);
    r.saddr = v6 ? {$urandom, $urandom, $urandom, $urandom} : 128'($urandom);
    r.daddr = v6 ? {$urandom, $urandom, $urandom, $urandom} : 128'($urandom);
    r.slen = 8'(v6 ? $urandom_range(0, 128) : ($urandom_range(0, 3) == 0 ? 0 : 96 + $urandom_range(0, 32)));
    r.dlen = 8'(v6 ? $urandom_range(0, 128) : ($urandom_range(0, 3) == 0 ? 0 : 96 + $urandom_range(0, 32)));
    if ($urandom_range(0, 3) == 0) r.slen = 8'($urandom_range(0, 8));
    if ($urandom_range(0, 15) == 0) r.dlen = 8'($urandom_range(129, 255));
    r.proto = 8'($urandom_range(0, 1) ? 6 : 17);
    r.proto_any = $urandom_range(0, 2) == 0;
    if ($urandom_range(0, 2) == 0) begin
      r.sport_lo = 0;
      r.sport_hi = 16'hffff;
      r.dport_lo = 0;
      r.dport_hi = 16'hffff;
    end else begin
      r.sport_lo = 16'($urandom_range(0, 40000));
      r.sport_hi = r.sport_lo + 16'($urandom_range(0, 20000));
      r.dport_lo = 16'($urandom_range(0, 1024));
      r.dport_hi = r.dport_lo + 16'($urandom_range(0, 3));
      if ($urandom_range(0, 9) == 0) r.dport_hi = r.dport_lo - 1'b1;
    end
    r.port_mask = $urandom_range(0, 3) == 0 ? 4'($urandom) : 4'hf;
    r.l4_states = $urandom_range(0, 3) == 0 ? 3'($urandom) : 3'b111;
    r.rule_priority = 16'($urandom_range(0, 2) == 0 ? 100 : $urandom);
    r.rule_id = 16'(id);
    r.action = 8'($urandom);
    r.reserved = {$urandom, $urandom};
    // Broad rules overlap the others, so candidates often tie or compete
    if ($urandom_range(0, 3) == 0) begin
      r.versions = 2'b11;
      r.slen = 8'($urandom_range(0, 1) ? 0 : 1);
      r.dlen = 0;
      r.proto_any = 1;
      r.sport_lo = 0;
      r.sport_hi = 16'hffff;
      r.dport_lo = 0;
      r.dport_hi = 16'hffff;
      r.port_mask = 4'hf;
      r.l4_states = 3'b111;
    end
    return r;
  endfunction

  function automatic ka_node_t leaf(int count);
    ka_node_t n;
    n = '0;
    n.is_leaf = 1;
    n.body.leaf.count = 2'(count);
    for (int i = 0; i < 3; i++) begin
      n.body.leaf.slots[i] = KA_SLOT_W'(rule_slots[$urandom_range(0, rule_slots.size() - 1)]);
    end
    n.body.leaf.reserved = 3'($urandom);
    return n;
  endfunction

  // One of the illegal forms, with the level it sits at
  function automatic ka_node_t illegal_node(int level, int quota);
    ka_node_t n;
    n = '0;
    n.body.inner.chunk = 5'($urandom_range(0, 18));
    n.body.inner.width = 4'($urandom_range(1, 4));
    n.body.inner.shift = 4'($urandom_range(0, 12));
    case ($urandom_range(0, 5))
      0: n.body.inner.chunk = 5'($urandom_range(19, 31));
      1: n.body.inner.width = 0;
      2: n.body.inner.width = 4'($urandom_range(12, 15));
      3: begin
        n.body.inner.width = 4'($urandom_range(2, 4));
        n.body.inner.shift = 4'($urandom_range(17 - n.body.inner.width, 15));
      end
      4: n.body.inner.base = 11'(1);
      default: begin
        if (quota < 3) begin
          n = leaf(quota + 1);
        end else begin
          n.body.inner.chunk = 5'($urandom_range(19, 31));
        end
      end
    endcase
    return n;
  endfunction

  // Builds a subtree below a node at this level and returns the node
  function automatic ka_node_t build(int level, int quota);
    ka_node_t n;
    int width, block, base;
    if (level < Levels && $urandom_range(0, 99) < illegal_percent) return illegal_node(level, quota);
    if (level == Levels || (!deep && $urandom_range(0, 99) < leaf_percent)) begin
      if (level == Levels && $urandom_range(0, 99) < illegal_percent) begin
        // An internal node at level 7, legal in every other field
        n = '0;
        n.body.inner.width = 1;
        return n;
      end
      return leaf(deep ? quota : $urandom_range(0, quota));
    end
    width = deep ? 1 : $urandom_range(1, max_width);
    block = 1 << width;
    base = ((next_free[level+1] + block - 1) / block) * block;
    if (base + block > region * Half + Half) return leaf($urandom_range(0, quota));
    next_free[level+1] = base + block;
    n = '0;
    n.body.inner.chunk = 5'($urandom_range(0, 18));
    // Address and port chunks vary more than chunk 0
    if ($urandom_range(0, 1)) n.body.inner.chunk = 5'($urandom_range(1, 2));
    n.body.inner.width = 4'(width);
    n.body.inner.shift = 4'($urandom_range(0, 16 - width));
    n.body.inner.base = 11'(base);
    n.body.inner.reserved = 13'($urandom);
    n.body.inner.reserved_base = 1'($urandom);
    for (int i = 0; i < block; i++) begin
      node_write_t w;
      w.level = level + 1;
      w.index = base + i;
      w.row = build(level + 1, quota);
      node_plan.push_back(w);
    end
    return n;
  endfunction

  task automatic load_program(input ka_quota_t quota, input int rules, output ka_program_t p);
    node_plan.delete();
    rule_slots.delete();
    aim_rules.delete();
    region = 1 - region;
    for (int level = 1; level <= Levels; level++) next_free[level] = region * Half;
    for (int i = 0; i < rules; i++) begin
      ka_rule_t r;
      int slot;
      slot = region * Half + $urandom_range(0, Half - 1);
      r = random_rule(slot);
      // Two broad rules of equal priority in every program
      if (i < 2) begin
        r.versions = 2'b11;
        r.slen = 0;
        r.dlen = 0;
        r.proto_any = 1;
        r.sport_lo = 0;
        r.sport_hi = 16'hffff;
        r.dport_lo = 0;
        r.dport_hi = 16'hffff;
        r.port_mask = 4'hf;
        r.l4_states = 3'b111;
        r.rule_priority = 100;
      end
      rule_slots.push_back(slot);
      aim_rules.push_back(r);
    end
    p = '0;
    p.quota = quota;
    p.root0 = build(0, quota.q0);
    p.root1 = build(0, quota.q1);
    if (!deep && $urandom_range(0, 3) == 0) p.root1 = KA_EMPTY_LEAF;
    p.miss_action = 8'($urandom);
    p.non_ip_action = 8'($urandom);
    p.unparsed_action = 8'($urandom);

    // Rows of the previous program may be rewritten once no key of it is live
    wait_old_clear();
    for (int i = 0; i < rules; i++) write_rule(rule_slots[i], aim_rules[i]);
    foreach (node_plan[i]) write_node(node_plan[i].level, node_plan[i].index, node_plan[i].row);
  endtask

  task automatic run(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // A verdict that never comes fails here instead of hanging the run
  task automatic drain();
    int waited;
    key_mode = 0;
    ready_percent = 100;
    waited = 0;
    while ((key_q.size() > 0 || expect_q.size() > 0) && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (waited == 20000) begin
      fail($sformatf("%0d keys and %0d verdicts still missing", key_q.size(), expect_q.size()));
      key_q.delete();
      expect_q.delete();
    end
    run(4);
  endtask

  // Rule and node writes into the idle half while traffic runs
  bit storm;

  task automatic storm_writes();
    while (storm) begin
      int slot;
      // APB is held during a commit's wait, so no row enters then
      while (commit_req) @(negedge clk);
      slot = (1 - region) * Half + $urandom_range(0, Half - 1);
      rule_mem[slot] = random_rule(slot);
      write_rule(slot, rule_mem[slot]);
      if ($urandom_range(0, 1)) begin
        write_node($urandom_range(1, Levels), (1 - region) * Half + $urandom_range(0, Half - 1),
                   ka_node_t'({$urandom, $urandom}));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    ka_program_t p;
    int seed;
    int programs;
    longint measure_start;
    int unprog_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("programs=%d", programs)) programs = 12;
    void'($urandom(seed));

    rst_n = 0;
    key_valid = 0;
    node_wr_valid = 0;
    rule_wr_valid = 0;
    commit_req = 0;
    shadow = KA_PROGRAM_RESET;
    shadow_model = KA_PROGRAM_RESET;
    committed = KA_PROGRAM_RESET;
    m_avd_tready = 1;
    key_mode = 0;
    ready_percent = 100;
    region = 1;
    illegal_percent = 0;
    leaf_percent = 30;
    max_width = 3;
    repeat (4) @(negedge clk);
    rst_n = 1;

    // Unprogrammed: every IP frame takes MISS action 0
    key_mode = 1;
    key_percent = 40;
    run(300);
    drain();

    // Random programs, each committed with traffic running
    key_mode = 1;
    key_percent = 30;
    ready_percent = 80;
    aim_keys = 1;
    for (int n = 0; n < programs; n++) begin
      ka_quota_t quota;
      quota.q0 = 2'($urandom_range(0, 3));
      quota.q1 = 2'($urandom_range(0, 3 - quota.q0));
      illegal_percent = (n % 3 == 2) ? 8 : 0;
      deep = 0;
      load_program(quota, $urandom_range(3, 10), p);
      commit(p);
      run(600);

      // A change of defaults committed right behind, then a third commit
      if (n % 2 == 1) begin
        p.miss_action++;
        p.non_ip_action++;
        commit(p);
        p.unparsed_action++;
        commit(p);
        run(200);
      end
    end
    drain();

    // Two full-depth trees at full quota, one key per slot, outputs ready
    illegal_percent = 0;
    deep = 1;
    load_program('{q1: 2'd1, q0: 2'd2}, 16, p);
    commit(p);
    drain();
    measure_stalls = 1;
    issue_stalls = 0;
    key_mode = 2;
    run(3000);
    drain();
    $display("one key per slot, full depth and quota: %0d issue stalls, max %0d queued",
             issue_stalls, max_queue);
    if (issue_stalls != 0) fail("issue stalled at one key per slot");
    measure_stalls = 0;

    // An update storm at one key per slot needs forced slots
    forced_seen = 0;
    key_mode = 2;
    ip_only = 1;
    storm = 1;
    fork
      storm_writes();
    join_none
    run(2000);
    storm = 0;
    drain();
    ip_only = 0;
    $display("one key per slot with a write storm: %0d forced slots", forced_seen);
    if (forced_seen == 0) fail("no forced slot in the storm");

    // Line rate during an update storm, with commits of defaults
    max_queue = 0;
    forced_seen = 0;
    key_mode = 3;
    storm = 1;
    fork
      storm_writes();
    join_none
    measure_start = cycle;
    for (int i = 0; i < 20; i++) begin
      run(400);
      p.miss_action++;
      commit(p);
    end
    storm = 0;
    run(400);
    $display("148.8 Mpps with a write storm: %0d cycles, %0d forced slots, max %0d queued",
             cycle - measure_start, forced_seen, max_queue);
    drain();

    // Backpressure on m_avd
    deep = 0;
    load_program('{q1: 2'd1, q0: 2'd1}, 12, p);
    commit(p);
    key_mode = 1;
    key_percent = 60;
    for (int i = 0; i < 10; i++) begin
      ready_percent = (i % 2) ? 10 : 50;
      run(500);
    end
    drain();

    // Reset in mid-traffic with a rule row pending, keys offered from the
    // first cycle after it, then a full program written again
    key_mode = 1;
    key_percent = 60;
    ready_percent = 70;
    run(300);
    write_rule((1 - region) * Half + 5, random_rule(5));
    @(negedge clk);
    rst_n = 0;
    key_mode = 0;
    key_q.delete();
    expect_q.delete();
    recent_cycle.delete();
    recent_gen.delete();
    commits = 0;
    is_programmed = 0;
    committed = KA_PROGRAM_RESET;
    shadow = KA_PROGRAM_RESET;
    shadow_model = KA_PROGRAM_RESET;
    node_wr_valid = 0;
    rule_wr_valid = 0;
    commit_req = 0;
    repeat (3) @(negedge clk);
    unprog_before = unprog_seen;
    rst_n = 1;
    key_mode = 1;
    run(300);
    drain();
    if (unprog_seen == unprog_before) fail("no unprogrammed verdict after the reset");
    load_program('{q1: 2'd2, q0: 2'd1}, 8, p);
    commit(p);
    key_mode = 1;
    run(1000);
    drain();

    $display("checked %0d verdicts: %0d hits, %0d node errors, %0d NON_IP, %0d UNPARSED, %0d unprogrammed, %0d ties between rules, %0d keys at a commit",
             checked, hits_seen, errors_seen, non_ip_seen, unparsed_seen, unprog_seen, tie_seen,
             commit_issue_seen);
    $display("issue to verdict at most %0d cycles; rule row in memory within %0d, node row within %0d, commit within %0d",
             max_latency, max_rule_land, max_node_land, max_commit_wait);
    if (checked < 1000) fail("too few verdicts checked");
    if (hits_seen == 0 || errors_seen == 0) fail("no hit or no node error seen");
    if (tie_seen == 0) fail("no equal priorities among matching candidates");
    if (commit_issue_seen == 0) fail("no key issued at a commit's boundary");
    if (old_live_seen == 0) fail("OLD_LIVE never expected set");
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "acl pipe test failed");
    end
    $finish;
  end

endmodule
