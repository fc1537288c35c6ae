// Random legal traffic for the ACL lookup harness, so its properties also run in simulation.
module tb_acl_sva;
  import kt_pkg::*;
  import kt_acl_pkg::*;

  localparam int unsigned Levels = 2;
  localparam int unsigned Nodes = 8;
  localparam int unsigned Slots = 8;
  localparam int unsigned LevelW = $clog2(Levels + 1);
  localparam int unsigned NodeAddrW = $clog2(Nodes);
  localparam int unsigned SlotW = $clog2(Slots);

  logic                     clk;
  logic                     rst_n;
  logic                     key_valid;
  kt_full_key_t             key;
  kt_frame_kind_e           kind;
  logic                     node_wr_valid;
  logic     [   LevelW-1:0] node_wr_level;
  logic     [NodeAddrW-1:0] node_wr_index;
  ka_node_t                 node_wr_row;
  logic                     rule_wr_valid;
  logic     [    SlotW-1:0] rule_wr_slot;
  ka_rule_t                 rule_wr_row;
  ka_program_t              shadow;
  logic                     commit_req;
  logic                     m_avd_tready;

  kt_acl_formal #(
      .Levels(Levels),
      .Nodes (Nodes),
      .Slots (Slots)
  ) u_harness (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .key_valid_i    (key_valid),
    .key_i          (key),
    .kind_i         (kind),
    .node_wr_valid_i(node_wr_valid),
    .node_wr_level_i(node_wr_level),
    .node_wr_index_i(node_wr_index),
    .node_wr_row_i  (node_wr_row),
    .rule_wr_valid_i(rule_wr_valid),
    .rule_wr_slot_i (rule_wr_slot),
    .rule_wr_row_i  (rule_wr_row),
    .shadow_i       (shadow),
    .commit_req_i   (commit_req),
    .m_avd_tready_i (m_avd_tready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // TRAFFIC MIX
  // ---------------------------------------------------------------------------
  // Percentages, redrawn every epoch
  int unsigned key_pct;
  int unsigned ready_pct;
  int unsigned node_pct;
  int unsigned rule_pct;
  int unsigned commit_pct;
  int unsigned epoch_left;

  function automatic void new_epoch();
    key_pct    = ($urandom_range(3, 0) == 0) ? 30 : 100;
    ready_pct  = ($urandom_range(3, 0) == 0) ? 20 : 100;
    node_pct   = $urandom_range(60, 5);
    rule_pct   = $urandom_range(60, 5);
    commit_pct = $urandom_range(10, 1);
    epoch_left = $urandom_range(2000, 200);
  endfunction

  function automatic logic chance(int unsigned pct);
    return $urandom_range(99, 0) < pct;
  endfunction

  // ---------------------------------------------------------------------------
  // ROWS, PROGRAMS AND KEYS
  // ---------------------------------------------------------------------------
  // Addresses and ports come from small pools, and prefixes are short or
  // exact, so that rules hit often and ties between priorities happen.
  logic [KA_ADDR_W-1:0] addr_pool[4];

  function automatic ka_node_t random_node(int unsigned level);
    ka_node_t node;
    int unsigned width;
    node = '0;
    if (level < Levels && chance(65)) begin
      width                  = $urandom_range(NodeAddrW, 1);
      node.body.inner.chunk  = KA_CHUNK_SEL_W'($urandom_range(18, 0));
      node.body.inner.width  = KA_WIDTH_W'(width);
      node.body.inner.shift  = KA_SHIFT_W'($urandom_range(16 - width, 0));
      node.body.inner.base   = KA_NODE_ADDR_W'($urandom_range(Nodes - 1, 0) & ~((1 << width) - 1));
      if (chance(3)) begin
        node = ka_node_t'({$urandom, $urandom});
      end
    end else begin
      node.is_leaf         = 1'b1;
      node.body.leaf.count = KA_COUNT_W'(chance(85) ? (chance(80) ? 1 : 0) : $urandom_range(3, 2));
      for (int k = 0; k < KA_LEAF_SLOTS; k++) begin
        node.body.leaf.slots[k] = KA_SLOT_W'($urandom_range(Slots - 1, 0));
      end
    end
    return node;
  endfunction

  function automatic ka_rule_t random_rule();
    ka_rule_t rule;
    rule               = '0;
    rule.saddr         = addr_pool[$urandom_range(3, 0)];
    rule.daddr         = addr_pool[$urandom_range(3, 0)];
    rule.slen          = chance(75) ? KA_PREFIX_LEN_W'($urandom_range(3, 0)) :
        KA_PREFIX_LEN_W'($urandom_range(130, 120));
    rule.dlen          = chance(75) ? KA_PREFIX_LEN_W'($urandom_range(3, 0)) :
        KA_PREFIX_LEN_W'($urandom_range(130, 120));
    rule.sport_lo      = chance(85) ? 16'h0000 : 16'($urandom_range(3, 0));
    rule.sport_hi      = chance(85) ? 16'hFFFF : 16'($urandom_range(4, 1));
    rule.dport_lo      = chance(85) ? 16'h0000 : 16'($urandom_range(3, 0));
    rule.dport_hi      = chance(85) ? 16'hFFFF : 16'($urandom_range(4, 1));
    rule.proto         = 8'($urandom_range(7, 5));
    rule.proto_any     = chance(80);
    rule.port_mask     = chance(80) ? 4'hF : 4'($urandom);
    rule.l4_states     = chance(80) ? 3'h7 : 3'($urandom);
    rule.versions      = chance(80) ? 2'h3 : 2'($urandom);
    rule.rule_priority = KA_PRIORITY_W'($urandom_range(7, 0));
    rule.rule_id       = KA_RULE_ID_W'($urandom);
    rule.action        = KA_ACTION_W'($urandom);
    rule.reserved      = chance(10) ? KA_RULE_RSVD_W'($urandom) : '0;
    return rule;
  endfunction

  function automatic ka_program_t random_program();
    ka_program_t prog;
    int unsigned q0;
    prog                 = '0;
    prog.root0           = random_node(0);
    prog.root1           = chance(20) ? KA_EMPTY_LEAF : random_node(0);
    q0                   = chance(70) ? $urandom_range(2, 1) : $urandom_range(3, 0);
    prog.quota.q0        = KA_QUOTA_W'(q0);
    prog.quota.q1        = KA_QUOTA_W'(chance(70) ? 3 - q0 : $urandom_range(3 - q0, 0));
    prog.miss_action     = KA_ACTION_W'($urandom);
    prog.non_ip_action   = KA_ACTION_W'($urandom);
    prog.unparsed_action = KA_ACTION_W'($urandom);
    return prog;
  endfunction

  function automatic kt_full_key_t random_key();
    kt_full_key_t k;
    k          = '0;
    k.l4_state = chance(70) ? KT_L4_PRESENT : kt_l4_state_e'($urandom_range(2, 1));
    k.ipv6     = 1'($urandom);
    k.port     = 2'($urandom);
    k.proto    = 8'($urandom_range(7, 5));
    k.sport    = 16'($urandom_range(5, 0));
    k.dport    = 16'($urandom_range(5, 0));
    k.saddr    = addr_pool[$urandom_range(3, 0)] ^ KA_ADDR_W'($urandom_range(3, 0));
    k.daddr    = addr_pool[$urandom_range(3, 0)] ^ (KA_ADDR_W'($urandom_range(3, 0)) << 126);
    return k;
  endfunction

  // A free row is reached by neither the live program nor, while it is live,
  // the previous one
  function automatic logic node_free(int unsigned level, int unsigned index);
    return !u_harness.reach_live.nodes[level][index] && !u_harness.reach_prev.nodes[level][index];
  endfunction

  function automatic logic slot_free(int unsigned slot);
    return !u_harness.reach_live.slots[slot] && !u_harness.reach_prev.slots[slot];
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge. The done flags of a cycle are read
  // just after its inputs settle, and acted on at the next falling edge.
  int unsigned cycles;
  int unsigned reset_left;
  logic        node_done_seen;
  logic        rule_done_seen;
  logic        commit_done_seen;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 30000;
    end
    for (int i = 0; i < 4; i++) begin
      addr_pool[i] = {$urandom, $urandom, $urandom, $urandom};
    end

    // The memories are not swept, so they start with any contents
    for (int i = 0; i < Nodes; i++) begin
      u_harness.u_walk.g_level[1].u_nodes.g_flops.mem_q[i] = random_node(1);
      u_harness.u_walk.g_level[2].u_nodes.g_flops.mem_q[i] = random_node(2);
    end
    for (int s = 0; s < Slots; s++) begin
      u_harness.u_match.u_rules.g_flops.mem_q[s] = random_rule();
    end

    new_epoch();
    rst_n            = 1'b0;
    reset_left       = 3;
    key_valid        = 1'b0;
    key              = '0;
    kind             = KT_FRAME_IP;
    node_wr_valid    = 1'b0;
    node_wr_level    = '0;
    node_wr_index    = '0;
    node_wr_row      = '0;
    rule_wr_valid    = 1'b0;
    rule_wr_slot     = '0;
    rule_wr_row      = '0;
    shadow           = KA_PROGRAM_RESET;
    commit_req       = 1'b0;
    m_avd_tready     = 1'b1;
    node_done_seen   = 1'b0;
    rule_done_seen   = 1'b0;
    commit_done_seen = 1'b0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (epoch_left == 0) begin
        new_epoch();
      end
      epoch_left = epoch_left - 1;

      if (reset_left != 0) begin
        reset_left    = reset_left - 1;
        rst_n         = 1'b0;
        node_wr_valid = 1'b0;
        rule_wr_valid = 1'b0;
        commit_req    = 1'b0;
      end else if (cycle > 100 && $urandom_range(4999, 0) == 0) begin
        reset_left    = $urandom_range(3, 1);
        rst_n         = 1'b0;
        node_wr_valid = 1'b0;
        rule_wr_valid = 1'b0;
        commit_req    = 1'b0;
      end else begin
        rst_n = 1'b1;

        // Pending rows stay until written, then a new row may follow at once
        if (node_done_seen) begin
          node_wr_valid = 1'b0;
        end
        if (rule_done_seen) begin
          rule_wr_valid = 1'b0;
        end
        if (commit_done_seen) begin
          commit_req = 1'b0;
        end else if (!commit_req && chance(commit_pct) && chance(20)) begin
          shadow     = random_program();
          commit_req = 1'b1;
        end

        if (!commit_req && !node_wr_valid && chance(node_pct)) begin
          node_wr_level = LevelW'($urandom_range(Levels, 1));
          node_wr_index = NodeAddrW'($urandom_range(Nodes - 1, 0));
          if (node_free(node_wr_level, node_wr_index)) begin
            node_wr_row   = random_node(node_wr_level);
            node_wr_valid = 1'b1;
          end
        end
        if (!commit_req && !rule_wr_valid && chance(rule_pct)) begin
          rule_wr_slot = SlotW'($urandom_range(Slots - 1, 0));
          if (slot_free(rule_wr_slot)) begin
            rule_wr_row   = random_rule();
            rule_wr_valid = 1'b1;
          end
        end
      end

      key_valid    = chance(key_pct);
      key          = random_key();
      kind         = chance(90) ? KT_FRAME_IP : kt_frame_kind_e'($urandom_range(2, 1));
      m_avd_tready = chance(ready_pct);

      #1;
      node_done_seen   = u_harness.node_wr_done;
      rule_done_seen   = u_harness.rule_wr_done;
      commit_done_seen = u_harness.commit_done;
    end
  end

  // ---------------------------------------------------------------------------
  // COVERAGE OF THE RUN
  // ---------------------------------------------------------------------------
  int unsigned pushes;
  int unsigned hits;
  int unsigned deep_hits;
  int unsigned old_pushes;
  int unsigned old_writes;
  int unsigned row_commits;
  int unsigned commits;
  int unsigned errors;

  always @(posedge clk) begin
    if (rst_n) begin
      pushes      <= pushes + 32'(u_harness.push);
      hits        <= hits + 32'(u_harness.cover_hit);
      deep_hits   <= deep_hits + 32'(u_harness.cover_deep_hit);
      old_pushes  <= old_pushes + 32'(u_harness.cover_two_generations);
      old_writes  <= old_writes + 32'(u_harness.cover_old_write);
      row_commits <= row_commits + 32'(u_harness.cover_commit_after_row);
      commits     <= commits + 32'(u_harness.commit_done);
      errors      <= errors + 32'(u_harness.push && u_harness.avd.error);
    end
  end

  initial begin
    pushes      = 0;
    hits        = 0;
    deep_hits   = 0;
    old_pushes  = 0;
    old_writes  = 0;
    row_commits = 0;
    commits     = 0;
    errors      = 0;
    wait (cycles != 0);
    repeat (cycles + 1) @(posedge clk);
    $display("%0d verdicts, %0d hits, %0d through both levels, %0d node errors", pushes, hits,
             deep_hits, errors);
    $display("%0d commits, %0d after a pending row, %0d old-generation verdicts after a commit",
             commits, row_commits, old_pushes);
    $display("%0d rows written beside old-generation lookups", old_writes);
    if (hits == 0 || deep_hits == 0 || old_pushes == 0 || old_writes == 0 || row_commits == 0 ||
        errors == 0) begin
      $error("the run missed a case the properties are about");
    end
    $finish;
  end

endmodule
