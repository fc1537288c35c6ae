// ACL lookup pipeline at two levels of eight nodes against a combinational walk of its memories.
`include "kt_assert.svh"

module kt_acl_formal
  import kt_pkg::*;
  import kt_acl_pkg::*;
#(
  parameter  int unsigned Levels    = 2,
  parameter  int unsigned Nodes     = 8,
  parameter  int unsigned Slots     = 8,
  parameter  int unsigned OutDepth  = 4,
  localparam int unsigned LevelW    = $clog2(Levels + 1),
  localparam int unsigned NodeAddrW = $clog2(Nodes),
  localparam int unsigned SlotW     = $clog2(Slots)
) (
  input logic clk_i,
  input logic rst_ni,

  // Key FIFO head
  input logic           key_valid_i,
  input kt_full_key_t   key_i,
  input kt_frame_kind_e kind_i,

  // Pending rows, program shadows and COMMIT, as the register unit drives them
  input logic                     node_wr_valid_i,
  input logic     [   LevelW-1:0] node_wr_level_i,
  input logic     [NodeAddrW-1:0] node_wr_index_i,
  input ka_node_t                 node_wr_row_i,
  input logic                     rule_wr_valid_i,
  input logic     [    SlotW-1:0] rule_wr_slot_i,
  input ka_rule_t                 rule_wr_row_i,
  input ka_program_t              shadow_i,
  input logic                     commit_req_i,

  input logic m_avd_tready_i
);

  // Cycles after issue, from the lookup timeline: T0 reads level L in cycle
  // 2L and T1 one cycle later, rule read k is in cycle RuleRead + k, and the
  // verdict is pushed in cycle PushCycle.
  localparam int unsigned RuleRead = KA_LEVEL_CYCLES * Levels + 3;
  localparam int unsigned LastRead = RuleRead + KA_LEAF_SLOTS - 1;
  localparam int unsigned PushCycle = RuleRead + 6;
  localparam int unsigned OutW = $clog2(OutDepth + 1);
  localparam int unsigned OutPtrW = $clog2(OutDepth);  // a power of two, so pointers wrap

  // ---------------------------------------------------------------------------
  // DESIGN UNDER PROOF
  // ---------------------------------------------------------------------------
  logic                          key_ready;
  logic                          credit;
  logic                          reserve;
  logic                          force_slot;
  logic         [KA_PHASE_W-1:0] phase;
  logic                          node_wr_done;
  logic                          commit_done;
  logic                          old_live;
  logic                          programmed;
  logic         [  KA_GEN_W-1:0] generation;
  logic                          res_valid;
  ka_walk_res_t                  res;
  logic                          rule_wr_done;
  logic                          push;
  ka_avd_t                       avd;
  logic         [  KA_AVD_W-1:0] m_avd_tdata;
  logic                          m_avd_tvalid;
  ka_evt_t                       evt_walk;
  ka_evt_t                       evt_match;
  ka_evt_t                       evt_out;

  kt_acl_walk #(
      .Levels(Levels),
      .Nodes (Nodes)
  ) u_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .key_valid_i    (key_valid_i),
    .key_ready_o    (key_ready),
    .key_i          (key_i),
    .kind_i         (kind_i),
    .credit_i       (credit),
    .reserve_o      (reserve),
    .force_slot_i   (force_slot),
    .phase_o        (phase),
    .node_wr_valid_i(node_wr_valid_i),
    .node_wr_level_i(node_wr_level_i),
    .node_wr_index_i(node_wr_index_i),
    .node_wr_row_i  (node_wr_row_i),
    .node_wr_done_o (node_wr_done),
    .shadow_i       (shadow_i),
    .commit_req_i   (commit_req_i),
    .rule_wr_valid_i(rule_wr_valid_i),
    .commit_done_o  (commit_done),
    .old_live_o     (old_live),
    .programmed_o   (programmed),
    .generation_o   (generation),
    .res_valid_o    (res_valid),
    .res_o          (res),
    .evt_o          (evt_walk)
  );

  kt_acl_match #(
      .Levels(Levels),
      .Slots (Slots)
  ) u_match (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .phase_i        (phase),
    .res_valid_i    (res_valid),
    .res_i          (res),
    .rule_wr_valid_i(rule_wr_valid_i),
    .rule_wr_slot_i (rule_wr_slot_i),
    .rule_wr_row_i  (rule_wr_row_i),
    .rule_wr_done_o (rule_wr_done),
    .force_slot_o   (force_slot),
    .push_o         (push),
    .avd_o          (avd),
    .evt_o          (evt_match)
  );

  kt_acl_out #(
      .Depth(OutDepth)
  ) u_out (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .credit_o      (credit),
    .reserve_i     (reserve),
    .push_i        (push),
    .avd_i         (avd),
    .m_avd_tdata_o (m_avd_tdata),
    .m_avd_tvalid_o(m_avd_tvalid),
    .m_avd_tready_i(m_avd_tready_i),
    .evt_o         (evt_out)
  );

  logic unused_outputs;
  assign unused_outputs = ^{programmed, generation, evt_walk, evt_match, evt_out};

  // ---------------------------------------------------------------------------
  // MEMORY PORTS AND CONTENTS
  // ---------------------------------------------------------------------------
  typedef ka_node_t [Levels:1][Nodes-1:0] nodes_t;
  typedef ka_rule_t [Slots-1:0] rules_t;

  nodes_t                           mem_nodes;
  rules_t                           mem_rules;
  logic   [Levels:1]                node_read;
  logic   [Levels:1][NodeAddrW-1:0] node_read_addr;
  logic   [Levels:1]                node_write;
  logic   [Levels:1]                node_write_ok;
  logic                             rule_read;
  logic   [    SlotW-1:0]           rule_read_addr;
  logic                             rule_write;
  logic                             rule_write_ok;

  for (genvar level = 1; level <= Levels; level++) begin : g_mem_level
    for (genvar i = 0; i < Nodes; i++) begin : g_node
      assign mem_nodes[level][i] = u_walk.g_level[level].u_nodes.g_flops.mem_q[i];
    end
    assign node_read[level] = u_walk.g_level[level].u_nodes.req_i
        && !u_walk.g_level[level].u_nodes.we_i;
    assign node_read_addr[level] = u_walk.g_level[level].u_nodes.addr_i;
    assign node_write[level] = u_walk.g_level[level].u_nodes.req_i
        && u_walk.g_level[level].u_nodes.we_i;
    assign node_write_ok[level] = !node_write[level] || (node_wr_valid_i &&
        32'(node_wr_level_i) == level && u_walk.g_level[level].u_nodes.addr_i == node_wr_index_i &&
        u_walk.g_level[level].u_nodes.wdata_i == node_wr_row_i);
  end

  for (genvar s = 0; s < Slots; s++) begin : g_mem_rule
    assign mem_rules[s] = u_match.u_rules.g_flops.mem_q[s];
  end

  assign rule_read      = u_match.u_rules.req_i && !u_match.u_rules.we_i;
  assign rule_read_addr = u_match.u_rules.addr_i;
  assign rule_write     = u_match.u_rules.req_i && u_match.u_rules.we_i;
  assign rule_write_ok  = !rule_write || (rule_wr_valid_i && u_match.u_rules.addr_i == rule_wr_slot_i &&
      u_match.u_rules.wdata_i == rule_wr_row_i);

  // Rows are selected by comparing every index, which the solver takes far
  // better than a shift over a whole memory.
  function automatic ka_node_t node_at(nodes_t nodes, int unsigned level,
                                       logic [NodeAddrW-1:0] index);
    ka_node_t node;
    node = '0;
    for (int i = 0; i < Nodes; i++) begin
      if (32'(index) == i) begin
        node = nodes[level][i];
      end
    end
    return node;
  endfunction

  function automatic ka_rule_t rule_at(rules_t rules, logic [SlotW-1:0] slot);
    ka_rule_t rule;
    rule = '0;
    for (int s = 0; s < Slots; s++) begin
      if (32'(slot) == s) begin
        rule = rules[s];
      end
    end
    return rule;
  endfunction

  // ---------------------------------------------------------------------------
  // PROGRAMS
  // ---------------------------------------------------------------------------
  // A commit takes effect when the unit reports it. For software the previous
  // program stays live until OLD_LIVE has read clear after that commit.
  ka_program_t                prog_q;
  ka_program_t                prev_prog_q;
  logic                       prev_live_q;
  logic        [KA_GEN_W-1:0] gen_q;
  logic                       programmed_q;
  ka_program_t                prog_now;
  logic        [KA_GEN_W-1:0] gen_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_q       <= KA_PROGRAM_RESET;
      prev_prog_q  <= KA_PROGRAM_RESET;
      prev_live_q  <= 1'b0;
      gen_q        <= '0;
      programmed_q <= 1'b0;
    end else if (commit_done) begin
      prog_q       <= shadow_i;
      prev_prog_q  <= prog_q;
      prev_live_q  <= 1'b1;
      gen_q        <= gen_q + 1'b1;
      programmed_q <= 1'b1;
    end else if (!old_live) begin
      prev_live_q <= 1'b0;
    end
  end

  assign prog_now = commit_done ? shadow_i : prog_q;
  assign gen_now  = commit_done ? gen_q + 1'b1 : gen_q;

  // ---------------------------------------------------------------------------
  // COMBINATIONAL WALK
  // ---------------------------------------------------------------------------
  // Node and rule rules of the specification, over the memories' contents.
  // Below the package's sizes a child address and a rule slot keep only their
  // low bits.
  typedef struct packed {
    logic [Levels:1]                read;
    logic [Levels:1][NodeAddrW-1:0] addr;
  } path_t;

  typedef struct packed {
    path_t    path;
    logic     error;
    ka_leaf_t leaf;
  } walk_t;

  typedef struct packed {
    logic [KA_LEAF_SLOTS-1:0]            read;
    logic [KA_LEAF_SLOTS-1:0][SlotW-1:0] slot;
  } rule_reads_t;

  function automatic logic inner_legal(ka_node_t node);
    int unsigned width;
    width = 32'(node.body.inner.width);
    return 32'(node.body.inner.chunk) <= 18 && width >= 1 && width <= 11 &&
        32'(node.body.inner.shift) + width <= 16 &&
        (32'(node.body.inner.base) & ((32'd1 << width) - 1)) == 0;
  endfunction

  function automatic logic [Nodes-1:0] children(ka_node_t node, int unsigned level);
    logic [Nodes-1:0] block;
    logic [31:0] low_bits;
    block = '0;
    if (!node.is_leaf && level < Levels && inner_legal(node)) begin
      low_bits = (32'd1 << node.body.inner.width) - 1;
      for (int j = 0; j < Nodes; j++) begin
        block[j] = ((32'(j) & ~low_bits) == (32'(node.body.inner.base) & (Nodes - 1) & ~low_bits));
      end
    end
    return block;
  endfunction

  function automatic logic [Slots-1:0] leaf_slots(ka_node_t node);
    logic [Slots-1:0] named;
    named = '0;
    if (node.is_leaf) begin
      for (int k = 0; k < KA_LEAF_SLOTS; k++) begin
        if (k < 32'(node.body.leaf.count)) begin
          named[SlotW'(node.body.leaf.slots[k])] = 1'b1;
        end
      end
    end
    return named;
  endfunction

  function automatic walk_t walk(ka_node_t root, logic [KA_QUOTA_W-1:0] quota, kt_full_key_t key,
                                 nodes_t nodes);
    walk_t result;
    ka_node_t node;
    logic done;
    logic [15:0] chunk;
    logic [31:0] child;
    result = '0;
    node   = root;
    done   = 1'b0;
    for (int level = 0; level <= Levels; level++) begin
      if (!done) begin
        if (node.is_leaf) begin
          done = 1'b1;
          if (node.body.leaf.count > quota) begin
            result.error = 1'b1;
          end else begin
            result.leaf = node.body.leaf;
          end
        end else if (level == Levels || !inner_legal(node)) begin
          done = 1'b1;
          result.error = 1'b1;
        end else begin
          chunk = '0;
          for (int c = 0; c < KT_CHUNKS; c++) begin
            if (32'(node.body.inner.chunk) == c) begin
              chunk = key[KT_CHUNK_W*(KT_CHUNKS-1-c)+:KT_CHUNK_W];
            end
          end
          child = 32'(node.body.inner.base) |
              ((32'(chunk) >> node.body.inner.shift) & ((32'd1 << node.body.inner.width) - 1));
          result.path.read[level+1] = 1'b1;
          result.path.addr[level+1] = NodeAddrW'(child);
          node = node_at(nodes, level + 1, NodeAddrW'(child));
        end
      end
    end
    return result;
  endfunction

  // Address bit 127 is the first bit of a prefix
  function automatic logic prefix_match(logic [KA_ADDR_W-1:0] address, logic [KA_ADDR_W-1:0] value,
                                        logic [KA_PREFIX_LEN_W-1:0] length);
    logic equal;
    equal = 1'b1;
    for (int i = 0; i < KA_ADDR_W; i++) begin
      if (i < 32'(length) && address[KA_ADDR_W-1-i] != value[KA_ADDR_W-1-i]) begin
        equal = 1'b0;
      end
    end
    return equal;
  endfunction

  function automatic logic rule_match(ka_rule_t rule, kt_full_key_t key);
    logic ranges_full;
    logic state_ok;
    ranges_full = rule.sport_lo == 16'h0000 && rule.sport_hi == 16'hFFFF &&
        rule.dport_lo == 16'h0000 && rule.dport_hi == 16'hFFFF;
    state_ok = 32'(key.l4_state) < KA_L4_STATES && rule.l4_states[key.l4_state];
    return rule.versions[key.ipv6] && prefix_match(key.saddr, rule.saddr, rule.slen) &&
        prefix_match(key.daddr, rule.daddr, rule.dlen) &&
        (rule.proto_any || rule.proto == key.proto) &&
        key.sport >= rule.sport_lo && key.sport <= rule.sport_hi &&
        key.dport >= rule.dport_lo && key.dport <= rule.dport_hi &&
        (ranges_full || key.l4_state == KT_L4_PRESENT) && rule.port_mask[key.port] && state_ok;
  endfunction

  // Read k serves T0's slot k below q0, then T1's slot k - q0 below q0 + q1
  function automatic rule_reads_t rule_plan(ka_quota_t quota, ka_leaf_t leaf0, ka_leaf_t leaf1);
    rule_reads_t plan;
    int unsigned k1;
    plan = '0;
    for (int k = 0; k < KA_LEAF_SLOTS; k++) begin
      if (k < 32'(quota.q0)) begin
        plan.read[k] = k < 32'(leaf0.count);
        plan.slot[k] = SlotW'(leaf0.slots[k]);
      end else begin
        k1 = 32'(k) - 32'(quota.q0);
        for (int j = 0; j < KA_LEAF_SLOTS; j++) begin
          if (k1 == j && j < 32'(quota.q1) && j < 32'(leaf1.count)) begin
            plan.read[k] = 1'b1;
            plan.slot[k] = SlotW'(leaf1.slots[j]);
          end
        end
      end
    end
    return plan;
  endfunction

  // Lowest priority of the candidates, T0 ahead of T1, lower position first.
  // The reads of the plan name exactly the candidates in that order, because
  // a leaf within its quota holds no more slots than the plan gives its tree.
  function automatic ka_avd_t verdict(ka_program_t prog, kt_full_key_t key, kt_frame_kind_e kind,
                                      logic [KA_GEN_W-1:0] generation, logic unprogrammed,
                                      logic error, rule_reads_t plan, rules_t rules);
    ka_avd_t  result;
    ka_rule_t rule;
    logic     hit;
    logic [KA_PRIORITY_W-1:0] best;
    result              = '0;
    result.generation   = generation;
    result.unprogrammed = unprogrammed;
    result.port         = key.port;
    result.non_ip       = kind == KT_FRAME_NON_IP;
    result.unparsed     = kind == KT_FRAME_UNPARSED;
    if (kind == KT_FRAME_NON_IP) begin
      result.action = prog.non_ip_action;
    end else if (kind == KT_FRAME_UNPARSED) begin
      result.action = prog.unparsed_action;
    end else begin
      result.l4_state = key.l4_state;
      result.ipv6     = key.ipv6;
      result.error    = error;
      result.action   = prog.miss_action;
      hit             = 1'b0;
      best            = '0;
      for (int k = 0; k < KA_LEAF_SLOTS; k++) begin
        rule = rule_at(rules, plan.slot[k]);
        if (plan.read[k] && rule_match(rule, key) && (!hit || rule.rule_priority < best)) begin
          hit            = 1'b1;
          best           = rule.rule_priority;
          result.rule_id = rule.rule_id;
          result.action  = rule.action;
        end
      end
      result.hit = hit;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // REACH OF A PROGRAM
  // ---------------------------------------------------------------------------
  // Every row that some key can lead a walk of the program to, which the
  // testbench uses to keep the software's side of slot reuse
  typedef struct packed {
    logic [Levels:1][Nodes-1:0] nodes;
    logic [Slots-1:0]           slots;
  } reach_t;

  function automatic reach_t reach(ka_program_t prog, nodes_t nodes);
    reach_t result;
    logic [Nodes-1:0] next;
    result = '0;
    next = children(prog.root0, 0) | children(prog.root1, 0);
    result.slots = leaf_slots(prog.root0) | leaf_slots(prog.root1);
    for (int level = 1; level <= Levels; level++) begin
      result.nodes[level] = next;
      next = '0;
      for (int j = 0; j < Nodes; j++) begin
        if (result.nodes[level][j]) begin
          next = next | children(nodes[level][j], level);
          result.slots = result.slots | leaf_slots(nodes[level][j]);
        end
      end
    end
    return result;
  endfunction

  reach_t reach_live;
  reach_t reach_prev;

  assign reach_live = reach(prog_q, mem_nodes);
  assign reach_prev = prev_live_q ? reach(prev_prog_q, mem_nodes) : '0;

  // ---------------------------------------------------------------------------
  // LOOKUPS IN FLIGHT
  // ---------------------------------------------------------------------------
  // Record p was issued p cycles ago, with the walk and verdict of its program
  // and the memories in its issue cycle.
  typedef struct packed {
    logic                valid;
    logic [KA_GEN_W-1:0] generation;
    path_t               walk0;
    path_t               walk1;
    rule_reads_t         rules;
    ka_avd_t             avd;
  } flight_t;

  walk_t                     walk0;
  walk_t                     walk1;
  flight_t                   issued;
  flight_t [PushCycle:1]     flight_q;
  flight_t [ PushCycle:0]    flight;
  logic                      issue;

  assign issue = key_ready;

  always_comb begin
    issued            = '0;
    issued.valid      = issue;
    issued.generation = gen_now;
    walk0             = '0;
    walk1             = '0;
    if (kind_i == KT_FRAME_IP) begin
      walk0        = walk(prog_now.root0, prog_now.quota.q0, key_i, mem_nodes);
      walk1        = walk(prog_now.root1, prog_now.quota.q1, key_i, mem_nodes);
      issued.walk0 = walk0.path;
      issued.walk1 = walk1.path;
      issued.rules = rule_plan(prog_now.quota, walk0.leaf, walk1.leaf);
    end
    issued.avd = verdict(prog_now, key_i, kind_i, gen_now, !(programmed_q || commit_done),
                         walk0.error || walk1.error, issued.rules, mem_rules);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[PushCycle-1:1], issued};
    end
  end

  assign flight = {flight_q, issued};

  // Rows the walk of this cycle used, and the rows read, for the concurrent forms
  ka_node_t [Levels:1]        issued_node0;
  ka_node_t [Levels:1]        issued_node1;
  ka_rule_t [KA_LEAF_SLOTS-1:0] issued_rule;
  ka_node_t [Levels:1]        node_rdata;

  for (genvar level = 1; level <= Levels; level++) begin : g_issued_node
    assign issued_node0[level] = node_at(mem_nodes, level, issued.walk0.addr[level]);
    assign issued_node1[level] = node_at(mem_nodes, level, issued.walk1.addr[level]);
    assign node_rdata[level]   = u_walk.node_rdata[level];
  end

  for (genvar k = 0; k < KA_LEAF_SLOTS; k++) begin : g_issued_rule
    assign issued_rule[k] = rule_at(mem_rules, issued.rules.slot[k]);
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // The register unit holds a pending row until the unit reports it written,
  // holds COMMIT until it takes effect, accepts no row during a COMMIT, and
  // refuses a quota above three. No pending row lies on the walk of a lookup
  // issued now or not yet past its last read. Software that writes only rows
  // no live program reaches gives exactly that, with the OLD_LIVE of
  // property C, and the testbench checks it in simulation.
  logic                     node_busy_q;
  logic                     rule_busy_q;
  logic                     commit_busy_q;
  logic                     commit_ended_q;
  logic     [   LevelW-1:0] node_level_q;
  logic     [NodeAddrW-1:0] node_index_q;
  ka_node_t                 node_row_q;
  logic     [    SlotW-1:0] rule_slot_q;
  ka_rule_t                 rule_row_q;
  logic                     node_accept;
  logic                     rule_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_busy_q    <= 1'b0;
      rule_busy_q    <= 1'b0;
      commit_busy_q  <= 1'b0;
      commit_ended_q <= 1'b0;
    end else begin
      node_busy_q    <= node_wr_valid_i && !node_wr_done;
      rule_busy_q    <= rule_wr_valid_i && !rule_wr_done;
      commit_busy_q  <= commit_req_i && !commit_done;
      commit_ended_q <= commit_done;
    end
  end

  always_ff @(posedge clk_i) begin
    node_level_q <= node_wr_level_i;
    node_index_q <= node_wr_index_i;
    node_row_q   <= node_wr_row_i;
    rule_slot_q  <= rule_wr_slot_i;
    rule_row_q   <= rule_wr_row_i;
  end

  assign node_accept = node_wr_valid_i && !node_busy_q;
  assign rule_accept = rule_wr_valid_i && !rule_busy_q;

  logic node_on_path;
  logic rule_on_path;

  always_comb begin
    node_on_path = 1'b0;
    rule_on_path = 1'b0;
    for (int p = 0; p <= LastRead; p++) begin
      for (int level = 1; level <= Levels; level++) begin
        if (flight[p].valid && 32'(node_wr_level_i) == level &&
            ((flight[p].walk0.read[level] && flight[p].walk0.addr[level] == node_wr_index_i) ||
             (flight[p].walk1.read[level] && flight[p].walk1.addr[level] == node_wr_index_i))) begin
          node_on_path = 1'b1;
        end
      end
      for (int k = 0; k < KA_LEAF_SLOTS; k++) begin
        if (flight[p].valid && flight[p].rules.read[k] &&
            flight[p].rules.slot[k] == rule_wr_slot_i) begin
          rule_on_path = 1'b1;
        end
      end
    end
  end

  logic env_reset_ok;
  logic env_node_ok;
  logic env_rule_ok;
  logic env_commit_ok;
  logic env_key_ok;

  assign env_reset_ok = rst_ni || (!node_wr_valid_i && !rule_wr_valid_i && !commit_req_i);
  assign env_node_ok = (!node_busy_q || (node_wr_valid_i && node_wr_level_i == node_level_q &&
      node_wr_index_i == node_index_q && node_wr_row_i == node_row_q)) &&
      (!node_wr_valid_i || (node_wr_level_i != '0 && 32'(node_wr_level_i) <= Levels &&
      !node_on_path)) && (!node_accept || !commit_req_i);
  assign env_rule_ok = (!rule_busy_q || (rule_wr_valid_i && rule_wr_slot_i == rule_slot_q &&
      rule_wr_row_i == rule_row_q)) && (!rule_wr_valid_i || !rule_on_path) &&
      (!rule_accept || !commit_req_i);
  assign env_commit_ok = (!commit_busy_q || commit_req_i) && (!commit_ended_q || !commit_req_i) &&
      32'(shadow_i.quota.q0) + 32'(shadow_i.quota.q1) <= KA_LEAF_SLOTS;
  assign env_key_ok = kind_i != kt_frame_kind_e'(2'd3);

`ifdef KT_FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (env_reset_ok);
    assume (env_node_ok);
    assume (env_rule_ok);
    assume (env_commit_ok);
    assume (env_key_ok);
  end
`else
  `KT_ASSERT_ALWAYS(env_reset, env_reset_ok, clk_i, 1'b1)
  `KT_ASSERT_ALWAYS(env_node, env_node_ok)
  `KT_ASSERT_ALWAYS(env_rule, env_rule_ok)
  `KT_ASSERT_ALWAYS(env_commit, env_commit_ok)
  `KT_ASSERT_ALWAYS(env_key, env_key_ok)

  // The testbench writes only rows that no live program reaches, which must
  // keep every pending row off the walks in flight
  `KT_ASSERT_ALWAYS(contract_node, !node_wr_valid_i || (
                    !reach_live.nodes[node_wr_level_i][node_wr_index_i] &&
                    !reach_prev.nodes[node_wr_level_i][node_wr_index_i]))
  `KT_ASSERT_ALWAYS(contract_rule, !rule_wr_valid_i || (!reach_live.slots[rule_wr_slot_i] &&
                                                        !reach_prev.slots[rule_wr_slot_i]))
`endif

  // ---------------------------------------------------------------------------
  // PROPERTY A: THE COMBINATIONAL WALK
  // ---------------------------------------------------------------------------
  flight_t due;

  assign due = flight[PushCycle];

  `KT_ASSERT_ALWAYS(verdict_walk, !push || avd == due.avd)

  // ---------------------------------------------------------------------------
  // PROPERTY B: EVERY READ OF A LOOKUP IN ITS OWN GENERATION
  // ---------------------------------------------------------------------------
  // Each read is at the address of the walk taken at issue, in the cycle of
  // the timeline, and no row on that walk is written while the lookup is in
  // flight, so every read returns the row of the lookup's own generation.
  logic [Levels:1]                node_due;
  logic [Levels:1][NodeAddrW-1:0] node_due_addr;
  logic [Levels:1][ KA_GEN_W-1:0] node_due_gen;
  logic                           rule_due;
  logic           [    SlotW-1:0] rule_due_addr;
  logic           [ KA_GEN_W-1:0] rule_due_gen;

  always_comb begin
    for (int level = 1; level <= Levels; level++) begin
      if (flight[2*level].valid && flight[2*level].walk0.read[level]) begin
        node_due[level]      = 1'b1;
        node_due_addr[level] = flight[2*level].walk0.addr[level];
        node_due_gen[level]  = flight[2*level].generation;
      end else begin
        node_due[level]      = flight[2*level+1].valid && flight[2*level+1].walk1.read[level];
        node_due_addr[level] = flight[2*level+1].walk1.addr[level];
        node_due_gen[level]  = flight[2*level+1].generation;
      end
    end
    rule_due      = 1'b0;
    rule_due_addr = '0;
    rule_due_gen  = '0;
    for (int k = 0; k < KA_LEAF_SLOTS; k++) begin
      if (flight[RuleRead+k].valid && flight[RuleRead+k].rules.read[k]) begin
        rule_due      = 1'b1;
        rule_due_addr = flight[RuleRead+k].rules.slot[k];
        rule_due_gen  = flight[RuleRead+k].generation;
      end
    end
  end

  for (genvar level = 1; level <= Levels; level++) begin : g_read_path
    `KT_ASSERT_ALWAYS(node_read_path, node_read[level] == node_due[level] &&
                      (!node_due[level] || node_read_addr[level] == node_due_addr[level]))
  end

  `KT_ASSERT_ALWAYS(rule_read_path,
                    rule_read == rule_due && (!rule_due || rule_read_addr == rule_due_addr))

  // The memories change only by the pending rows, each written once, when the
  // unit reports it written
  `KT_ASSERT_ALWAYS(rows_written, &node_write_ok && node_wr_done == |node_write &&
                    rule_write_ok && rule_wr_done == rule_write)

  // ---------------------------------------------------------------------------
  // PROPERTY C: ROWS LAND BEFORE THE NEW GENERATION READS
  // ---------------------------------------------------------------------------
  // A pending row is not yet in memory. Its generation is the one current when
  // it was accepted, and a lookup of a later generation must not read while
  // it waits.
  logic [KA_GEN_W-1:0] node_gen_q;
  logic [KA_GEN_W-1:0] rule_gen_q;
  logic [KA_GEN_W-1:0] node_gen;
  logic [KA_GEN_W-1:0] rule_gen;

  always_ff @(posedge clk_i) begin
    node_gen_q <= node_gen;
    rule_gen_q <= rule_gen;
  end

  assign node_gen = node_accept ? gen_q : node_gen_q;
  assign rule_gen = rule_accept ? gen_q : rule_gen_q;

  function automatic logic later(logic [KA_GEN_W-1:0] reader, logic [KA_GEN_W-1:0] row);
    logic [KA_GEN_W-1:0] gap;
    gap = reader - row;
    return gap != '0 && !gap[KA_GEN_W-1];
  endfunction

  logic stale_read;

  always_comb begin
    stale_read = 1'b0;
    for (int level = 1; level <= Levels; level++) begin
      if (node_due[level]) begin
        stale_read = stale_read || (node_wr_valid_i && later(node_due_gen[level], node_gen)) ||
            (rule_wr_valid_i && later(node_due_gen[level], rule_gen));
      end
    end
    if (rule_due) begin
      stale_read = stale_read || (node_wr_valid_i && later(rule_due_gen, node_gen)) ||
          (rule_wr_valid_i && later(rule_due_gen, rule_gen));
    end
  end

  `KT_ASSERT_ALWAYS(rows_before_reads, !stale_read)

  // A commit needs its request, no pending row and no lookup of an earlier
  // generation before its last read. OLD_LIVE is set exactly while such a
  // lookup is in flight, which is what software relies on to reuse the rows of
  // the previous program.
  logic old_in_flight;

  always_comb begin
    old_in_flight = 1'b0;
    for (int p = 1; p <= LastRead; p++) begin
      old_in_flight = old_in_flight || (flight[p].valid && flight[p].generation != gen_q);
    end
  end

  `KT_ASSERT_ALWAYS(commit_rule, !commit_done || (commit_req_i && !node_wr_valid_i &&
                                                   !rule_wr_valid_i && !old_in_flight))
  `KT_ASSERT_ALWAYS(old_live_exact, old_live == old_in_flight)

  // ---------------------------------------------------------------------------
  // PROPERTY D: ISSUE ORDER
  // ---------------------------------------------------------------------------
  // Every lookup pushes one verdict, PushCycle cycles after its issue, so
  // pushes keep issue order. The verdict stream then carries the verdicts of
  // the walk in that order, none lost and none added.
  ka_avd_t [OutDepth-1:0] expect_q;
  logic    [    OutW-1:0] expect_n_q;
  logic                   avd_fire;

  assign avd_fire = m_avd_tvalid && m_avd_tready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q   <= '0;
      expect_n_q <= '0;
    end else begin
      automatic ka_avd_t [OutDepth-1:0] next = expect_q;
      automatic logic [OutW-1:0] count = expect_n_q;
      if (avd_fire && count != '0) begin
        next  = {ka_avd_t'('0), expect_q[OutDepth-1:1]};
        count = count - 1'b1;
      end
      for (int i = 0; i < OutDepth; i++) begin
        if (due.valid && 32'(count) == i) begin
          next[i] = due.avd;
        end
      end
      if (due.valid && 32'(count) < OutDepth) begin
        count = count + 1'b1;
      end
      expect_q   <= next;
      expect_n_q <= count;
    end
  end

  `KT_ASSERT_ALWAYS(push_on_time, push == due.valid)
  `KT_ASSERT_ALWAYS(avd_in_order, !m_avd_tvalid || (expect_n_q != '0 && m_avd_tdata == expect_q[0]))
  `KT_ASSERT_ALWAYS(avd_owed, expect_n_q == '0 || m_avd_tvalid)

  // ---------------------------------------------------------------------------
  // REACHED CASES
  // ---------------------------------------------------------------------------
  // The testbench counts these and fails a run that misses one
  logic commit_after_row_q;
  logic cover_hit;
  logic cover_deep_hit;
  logic cover_two_generations;
  logic cover_old_write;
  logic cover_commit_after_row;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_after_row_q <= 1'b0;
    end else if (!commit_req_i || commit_done) begin
      commit_after_row_q <= 1'b0;
    end else if (rule_wr_valid_i || node_wr_valid_i) begin
      commit_after_row_q <= 1'b1;
    end
  end

  assign cover_hit = push && due.avd.hit;
  assign cover_deep_hit = push && due.avd.hit && due.walk1.read[Levels] && due.walk0.read[Levels];
  assign cover_two_generations = push && due.generation != gen_q;
  assign cover_old_write = (node_wr_done || rule_wr_done) && old_in_flight;
  assign cover_commit_after_row = commit_done && commit_after_row_q;

  `KT_COVER(hit, cover_hit)
  `KT_COVER(deep_hit, cover_deep_hit)
  `KT_COVER(two_generations, cover_two_generations)
  `KT_COVER(old_write, cover_old_write)
  `KT_COVER(commit_after_row, cover_commit_after_row)

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  logic [OutW-1:0] in_flight;
  logic            queue_ok;

  always_comb begin
    in_flight = '0;
    for (int p = 1; p <= PushCycle; p++) begin
      in_flight = in_flight + OutW'(flight[p].valid);
    end
  end

  always_comb begin
    automatic int unsigned level = 32'(u_out.u_fifo.level_q);
    queue_ok = 32'(expect_n_q) == level + 32'(u_out.out_valid_q) &&
        u_out.u_fifo.wr_ptr_q == OutPtrW'(u_out.u_fifo.rd_ptr_q + OutPtrW'(level)) &&
        (u_out.out_valid_q || level == 0) && (!u_out.out_valid_q || u_out.out_q == expect_q[0]);
    for (int i = 0; i + 1 < OutDepth; i++) begin
      if (i < level) begin
        queue_ok = queue_ok && u_out.u_fifo.mem_q[OutPtrW'(u_out.u_fifo.rd_ptr_q + OutPtrW'(i))] ==
            expect_q[i+1];
      end
    end
  end

  `KT_ASSERT_ALWAYS(h_program, u_walk.committed_q == prog_q && u_walk.gen_q == gen_q &&
                    u_walk.programmed_q == programmed_q)
  `KT_ASSERT_ALWAYS(h_credits, u_out.reserved_q == in_flight &&
                    32'(in_flight) + 32'(expect_n_q) <= OutDepth)
  `KT_ASSERT_ALWAYS(h_queue, queue_ok)
  `KT_ASSERT_ALWAYS(h_pending, (!node_wr_valid_i || node_gen == gen_q) &&
                    (!rule_wr_valid_i || rule_gen == gen_q))

  for (genvar p = 1; p <= PushCycle; p++) begin : g_h_grid
    `KT_ASSERT_ALWAYS(h_grid, !flight[p].valid || u_walk.phase_q == KA_PHASE_W'(p % KA_SLOT))
  end
  `KT_ASSERT_ALWAYS(h_phase, u_walk.phase_q < KA_PHASE_W'(KA_SLOT))

endmodule
