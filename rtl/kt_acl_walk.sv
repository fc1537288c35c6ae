// Issue, committed program and the two tree walks over the level memories.
`include "kt_assert.svh"

module kt_acl_walk
  import kt_pkg::*;
  import kt_acl_pkg::*;
#(
  parameter  int unsigned Levels    = KA_LEVELS,           // level memories below the roots
  parameter  int unsigned Nodes     = KA_NODES,            // per level
  localparam int unsigned LevelW    = $clog2(Levels + 1),
  localparam int unsigned NodeAddrW = $clog2(Nodes)
) (
  input logic clk_i,
  input logic rst_ni,

  // Keys
  input  logic           key_valid_i,
  output logic           key_ready_o,
  input  kt_full_key_t   key_i,
  input  kt_frame_kind_e kind_i,

  // Output credits and forced slots
  input  logic                  credit_i,
  output logic                  reserve_o,
  input  logic                  force_slot_i,
  output logic [KA_PHASE_W-1:0] phase_o,

  // Node row writes
  input  logic                     node_wr_valid_i,
  input  logic     [   LevelW-1:0] node_wr_level_i,
  input  logic     [NodeAddrW-1:0] node_wr_index_i,
  input  ka_node_t                 node_wr_row_i,
  output logic                     node_wr_done_o,

  // Program and commit
  input  ka_program_t                shadow_i,
  input  logic                       commit_req_i,
  input  logic                       rule_wr_valid_i,
  output logic                       commit_done_o,
  output logic                       old_live_o,
  output logic                       programmed_o,
  output logic        [KA_GEN_W-1:0] generation_o,

  // Leaves to the match stage
  output logic         res_valid_o,
  output ka_walk_res_t res_o,

  output ka_evt_t evt_o
);

  // Fewer levels shorten the walk by two cycles each
  localparam int unsigned Shortened = KA_LEVEL_CYCLES * (KA_LEVELS - Levels);
  localparam int unsigned Stages = KA_WALK_CYCLES - Shortened;  // token registers 1 to 17
  localparam int unsigned LastRead = KA_LAST_READ - Shortened;

  // ---------------------------------------------------------------------------
  // SLOT GRID
  // ---------------------------------------------------------------------------
  logic [KA_PHASE_W-1:0] phase_q;
  logic                  boundary;
  logic                  issue;
  logic                  commit_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_q == KA_PHASE_W'(KA_SLOT - 1)) ? '0 : phase_q + 1'b1;
    end
  end

  assign boundary    = (phase_q == '0);
  assign issue       = boundary && key_valid_i && credit_i && !force_slot_i;
  assign key_ready_o = issue;
  assign reserve_o   = issue;
  assign phase_o     = phase_q;

  // ---------------------------------------------------------------------------
  // COMMITTED PROGRAM
  // ---------------------------------------------------------------------------
  ka_program_t                committed_q;
  ka_program_t                program_now;
  logic        [KA_GEN_W-1:0] gen_q;
  logic        [KA_GEN_W-1:0] gen_now;
  logic                       programmed_q;

  // A commit replaces the program at a boundary with no row pending and no
  // key of the previous generation before its last rule read.
  assign commit_fire = boundary && commit_req_i && !old_live_o && !node_wr_valid_i &&
      !rule_wr_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q  <= KA_PROGRAM_RESET;
      gen_q        <= '0;
      programmed_q <= 1'b0;
    end else if (commit_fire) begin
      committed_q  <= shadow_i;
      gen_q        <= gen_q + 1'b1;
      programmed_q <= 1'b1;
    end
  end

  // The key issuing at the commit's boundary already uses the new program
  assign program_now   = commit_fire ? shadow_i : committed_q;
  assign gen_now       = commit_fire ? gen_q + 1'b1 : gen_q;
  assign commit_done_o = commit_fire;
  assign programmed_o  = programmed_q;
  assign generation_o  = gen_q;

  // ---------------------------------------------------------------------------
  // OLD_LIVE
  // ---------------------------------------------------------------------------
  // Bit k of live_q is a key in cycle k after its issue, and old_q marks
  // those that issued before the last commit.
  logic [LastRead-1:1] live_q;
  logic [  LastRead:1] old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      old_q  <= '0;
    end else begin
      live_q <= {live_q[LastRead-2:1], issue};
      old_q <= {
        live_q[LastRead-1:1] & (old_q[LastRead-1:1] | {(LastRead - 1) {commit_fire}}), 1'b0
      };
    end
  end

  assign old_live_o = |old_q;

  // ---------------------------------------------------------------------------
  // KEY AND ISSUE STORE
  // ---------------------------------------------------------------------------
  logic         [KA_ID_W-1:0] id_q;
  kt_full_key_t               key_store_q  [KA_IDS];
  ka_issue_t                  issue_store_q[KA_IDS];
  ka_issue_t                  issue_now;

  always_comb begin
    issue_now              = '0;
    issue_now.kind         = kind_i;
    issue_now.generation   = gen_now;
    issue_now.unprogrammed = !(programmed_q || commit_fire);
    issue_now.quota        = program_now.quota;
    unique case (kind_i)
      KT_FRAME_NON_IP:   issue_now.default_action = program_now.non_ip_action;
      KT_FRAME_UNPARSED: issue_now.default_action = program_now.unparsed_action;
      default:           issue_now.default_action = program_now.miss_action;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_q <= '0;
    end else if (issue) begin
      id_q <= id_q + 1'b1;
    end
  end

  // The entry at id_q is written at every boundary, issue or not, to keep
  // issue off the enables of the whole store. Its last lookup issued at
  // least 24 cycles ago and read it last in cycle 17.
  always_ff @(posedge clk_i) begin
    if (boundary) begin
      key_store_q[id_q]   <= key_i;
      issue_store_q[id_q] <= issue_now;
    end
  end

  // ---------------------------------------------------------------------------
  // ROOTS
  // ---------------------------------------------------------------------------
  // T0 enters the walk at issue and T1 one cycle later, each with its root
  ka_walk_tok_t t0_entry, t1_entry, t1_q;
  ka_node_t root1_q, root_q;
  ka_walk_tok_t tok_q[1:Stages];

  always_comb begin
    t0_entry       = '0;
    t0_entry.valid = issue;
    t0_entry.tree  = 1'b0;
    t0_entry.id    = id_q;
    t0_entry.quota = program_now.quota.q0;
    t0_entry.done  = (kind_i != KT_FRAME_IP);
    t1_entry       = t0_entry;
    t1_entry.tree  = 1'b1;
    t1_entry.quota = program_now.quota.q1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_q <= '0;
    end else begin
      t1_q <= issue ? t1_entry : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      root1_q <= program_now.root1;
    end
    root_q <= issue ? program_now.root0 : root1_q;
  end

  // ---------------------------------------------------------------------------
  // LEVELS
  // ---------------------------------------------------------------------------
  // Token register s holds T0 in cycle s after issue and T1 in cycle s + 1.
  // Level L is read from register 2L and its node decoded from register
  // 2L + 1, so both trees read a level in two phases of the slot and the
  // third phase, (2L + 2) mod 3, is left for node writes.
  ka_node_t                node_rdata [1:Levels];
  logic                    level_req  [1:Levels];
  logic                    level_we   [1:Levels];
  logic                    level_read [1:Levels];
  logic                    level_write[1:Levels];
  logic         [Levels:1] level_done;
  ka_walk_tok_t            step_tok   [0:Levels];

  // Below the package's sizes only the low bits of a child address are used
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam logic [KA_PHASE_W-1:0] WritePhase = KA_PHASE_W'((2 * level + 2) % KA_SLOT);
    logic [NodeAddrW-1:0] addr;

    assign level_read[level] = tok_q[2*level].valid && !tok_q[2*level].done;
    assign level_write[level] = node_wr_valid_i && (node_wr_level_i == LevelW'(level)) &&
        (phase_q == WritePhase);
    assign level_req[level] = level_read[level] || level_write[level];
    assign level_we[level] = level_write[level];
    assign level_done[level] = level_write[level];
    assign addr = level_write[level] ? node_wr_index_i : NodeAddrW'(tok_q[2*level].addr);

    kt_ram_sp #(
        .Depth(Nodes),
        .Width($bits(ka_node_t))
    ) u_nodes (
      .clk_i  (clk_i),
      .req_i  (level_req[level]),
      .we_i   (level_we[level]),
      .addr_i (addr),
      .wdata_i(node_wr_row_i),
      .rdata_o(node_rdata[level])
    );

    `KT_ASSERT(write_in_free_phase, !(level_read[level] && level_write[level]))
  end

  assign node_wr_done_o = |level_done;

  // One decode per level, shared by both trees
  for (genvar level = 0; level <= Levels; level++) begin : g_step
    ka_walk_tok_t tok;
    ka_node_t node;
    kt_full_key_t key;
    logic [KT_CHUNK_W-1:0] chunk;
    logic [KA_NODE_ADDR_W-1:0] shifted;
    logic [KA_NODE_ADDR_W-1:0] width_mask;
    logic legal;

    assign tok = tok_q[2*level+1];
    if (level == 0) begin : g_root
      assign node = root_q;
    end else begin : g_memory
      assign node = node_rdata[level];
    end
    assign key = key_store_q[tok.id];

    always_comb begin
      chunk = '0;
      for (int c = 0; c < KT_CHUNKS; c++) begin
        if (node.body.inner.chunk == KA_CHUNK_SEL_W'(c)) begin
          chunk = key[KT_CHUNK_W*(KT_CHUNKS-1-c)+:KT_CHUNK_W];
        end
      end
    end

    assign shifted = KA_NODE_ADDR_W'(chunk >> node.body.inner.shift);
    assign width_mask = KA_NODE_ADDR_W'((1 << node.body.inner.width) - 1);
    assign legal = (level < Levels) && ka_inner_legal(
        node.body.inner.chunk, node.body.inner.shift, node.body.inner.width, node.body.inner.base
    );

    always_comb begin
      step_tok[level] = tok;
      if (tok.valid && !tok.done) begin
        step_tok[level].done = 1'b1;
        if (node.is_leaf) begin
          if (node.body.leaf.count > tok.quota) begin
            step_tok[level].error = 1'b1;
          end else begin
            step_tok[level].leaf = node.body.leaf;
          end
        end else if (!legal) begin
          step_tok[level].error = 1'b1;
        end else begin
          step_tok[level].done = 1'b0;
          step_tok[level].addr = node.body.inner.base | (shifted & width_mask);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 1; s <= Stages; s++) begin
        tok_q[s] <= '0;
      end
    end else begin
      tok_q[1] <= issue ? t0_entry : t1_q;
      for (int s = 2; s <= Stages; s++) begin
        tok_q[s] <= (s % 2 == 0) ? step_tok[(s-2)/2] : tok_q[s-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LEAVES
  // ---------------------------------------------------------------------------
  // In cycle 17 after issue T0 sits in the last register and T1 one before
  ka_walk_tok_t t0_leaf, t1_leaf;

  assign t0_leaf = tok_q[Stages];
  assign t1_leaf = tok_q[Stages-1];
  assign res_valid_o = t1_leaf.valid && t1_leaf.tree;

  always_comb begin
    res_o       = '0;
    res_o.issue = issue_store_q[t1_leaf.id];
    res_o.key   = key_store_q[t1_leaf.id];
    res_o.error = t0_leaf.error || t1_leaf.error;
    res_o.leaf0 = t0_leaf.leaf;
    res_o.leaf1 = t1_leaf.leaf;
  end

  // The next-node addresses of finished walks are not used
  logic unused_leaf_addr;
  assign unused_leaf_addr = ^{t0_leaf.addr, t1_leaf.addr};

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    evt_o        = '0;
    evt_o.commit = commit_fire;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(issue_on_boundary, issue |-> boundary)
  `KT_ASSERT(issue_with_key, issue |-> key_valid_i && credit_i && !force_slot_i)
  `KT_ASSERT(node_level_legal, node_wr_valid_i |-> (node_wr_level_i != '0))
  `KT_ASSERT(node_write_lands, node_wr_valid_i |-> ##[0:KA_NODE_LAND_MAX-1] node_wr_done_o)
  `KT_ASSERT(leaves_paired,
             res_valid_o |-> t0_leaf.valid && !t0_leaf.tree && (t0_leaf.id == t1_leaf.id))
  `KT_ASSERT(leaves_done, res_valid_o |-> t0_leaf.done && t1_leaf.done)
  `KT_ASSERT(
      leaves_in_quota,
      res_valid_o |-> (t0_leaf.leaf.count <= t0_leaf.quota) && (t1_leaf.leaf.count <= t1_leaf.quota))
  `KT_ASSERT(
      quota_legal,
      res_valid_o |-> (32'(res_o.issue.quota.q0) + 32'(res_o.issue.quota.q1) <= KA_LEAF_SLOTS))
  `KT_ASSERT(commit_without_old, commit_fire |-> !old_live_o)
  `KT_ASSERT(commit_without_rows, commit_fire |-> !node_wr_valid_i && !rule_wr_valid_i)
  // Keys in flight carry this generation or the one before
  `KT_ASSERT(
      two_generations,
      res_valid_o |-> (res_o.issue.generation == gen_q) || (res_o.issue.generation == gen_q - 1'b1))
  `KT_ASSERT(old_generation_only_old,
             res_valid_o && (res_o.issue.generation != gen_q) |-> old_q[Stages])
  `KT_ASSERT_KNOWN(issue_known, {issue, commit_fire, old_live_o})
  `KT_ASSERT(res_known, res_valid_o |-> !$isunknown(res_o))
  `KT_COVER(commit_held_by_old, boundary && commit_req_i && old_live_o)
  `KT_COVER(commit_held_by_row, boundary && commit_req_i && (node_wr_valid_i || rule_wr_valid_i))
  `KT_COVER(key_at_commit, commit_fire && issue)
  `KT_COVER(key_without_credit, boundary && key_valid_i && !credit_i)
  `KT_COVER(error_leaf, res_valid_o && res_o.error)

endmodule
