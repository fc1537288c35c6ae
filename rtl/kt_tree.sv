// Two-bank decision tree, one pipeline stage per level.
`include "kt_assert.svh"

module kt_tree
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Packets
  input  kt_tree_in_t in_i,
  output logic        vrd_valid_o,
  output kt_verdict_t vrd_o,

  // Node programming
  input  logic                         node_we_i,
  input  logic                         node_bank_i,
  input  logic     [KT_NODE_IDX_W-1:0] node_idx_i,
  input  kt_node_t                     node_wdata_i,
  input  logic                         node_rbank_i,
  input  logic     [KT_NODE_IDX_W-1:0] node_ridx_i,
  output kt_node_t                     node_rdata_o
);

  localparam int unsigned Levels = KT_TREE_LEVELS;
  localparam int unsigned PosW = Levels - 1;
  localparam int unsigned LevelW = $clog2(Levels);
  localparam int unsigned HeapW = KT_NODE_IDX_W + 1;
  localparam int unsigned FeatW = int'(FEAT_FLAGS) + 1;  // selects past the flags word read zero

  // ---------------------------------------------------------------------------
  // HEAP INDEX DECODE
  // ---------------------------------------------------------------------------
  // Heap index i sits on level L = floor(log2(i + 1)) at position i + 1 - 2^L.
  // Index 255 is outside the tree: a write there is dropped and a read gives 0.
  function automatic logic [LevelW:0] heap_level(logic [KT_NODE_IDX_W-1:0] index);
    logic [HeapW-1:0] ordinal;
    logic [ LevelW:0] level;
    ordinal = HeapW'(index) + 1'b1;
    level   = (LevelW + 1)'(Levels);
    for (int l = 0; l < Levels; l++) begin
      if (ordinal[l]) begin
        level = (LevelW + 1)'(l);
      end
    end
    return level;
  endfunction

  function automatic logic [PosW-1:0] heap_pos(logic [KT_NODE_IDX_W-1:0] index,
                                               logic [LevelW:0] level);
    logic [HeapW-1:0] ordinal;
    ordinal = HeapW'(index) + 1'b1;
    return PosW'(ordinal & ~(HeapW'(1) << level));
  endfunction

  logic [LevelW:0] wlevel, rlevel;
  logic [PosW-1:0] wpos, rpos;

  assign wlevel = heap_level(node_idx_i);
  assign wpos   = heap_pos(node_idx_i, wlevel);
  assign rlevel = heap_level(node_ridx_i);
  assign rpos   = heap_pos(node_ridx_i, rlevel);

  // ---------------------------------------------------------------------------
  // ENTRY
  // ---------------------------------------------------------------------------
  // A packet without a committed program is finished before the first level
  kt_verdict_t entry_vrd;

  always_comb begin
    entry_vrd                  = in_i.vrd;
    entry_vrd.cls              = '0;
    entry_vrd.action           = '0;
    entry_vrd.flags.bank       = in_i.bank;
    entry_vrd.flags.no_program = !in_i.bank_valid;
  end

  // ---------------------------------------------------------------------------
  // LEVELS
  // ---------------------------------------------------------------------------
  logic        [  Levels:0]                             valid;
  logic        [  Levels:0]                             done;
  logic        [  Levels:0][ PosW-1:0]                  pos;
  logic        [  Levels:0][FeatW-1:0][KT_SAMPLE_W-1:0] feat;
  kt_verdict_t [  Levels:0]                             vrd;
  kt_node_t    [Levels-1:0]                             rdata;

  assign valid[0] = in_i.valid;
  assign done[0]  = !in_i.bank_valid;
  assign pos[0]   = '0;
  assign feat[0]  = in_i.feat[FeatW-1:0];
  assign vrd[0]   = entry_vrd;

  for (genvar l = 0; l < Levels; l++) begin : g_level
    kt_tree_stage #(
        .Level(l)
    ) u_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (node_we_i && wlevel == (LevelW + 1)'(l)),
      .wbank_i(node_bank_i),
      .wpos_i (wpos),
      .wdata_i(node_wdata_i),
      .rbank_i(node_rbank_i),
      .rpos_i (rpos),
      .rdata_o(rdata[l]),
      .valid_i(valid[l]),
      .done_i (done[l]),
      .pos_i  (pos[l]),
      .feat_i (feat[l]),
      .vrd_i  (vrd[l]),
      .valid_o(valid[l+1]),
      .done_o (done[l+1]),
      .pos_o  (pos[l+1]),
      .feat_o (feat[l+1]),
      .vrd_o  (vrd[l+1])
    );
  end

  logic unused_tail;
  assign unused_tail  = ^{in_i.feat[KT_FEATURES-1:FeatW], pos[Levels], feat[Levels]};

  assign vrd_valid_o  = valid[Levels];
  assign vrd_o        = vrd[Levels];
  assign node_rdata_o = (rlevel < (LevelW + 1)'(Levels)) ? rdata[rlevel[LevelW-1:0]] : '0;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The register unit writes only a bank that no packet in the tree uses
  logic [1:0] bank_used;

  always_comb begin
    bank_used = '0;
    if (in_i.valid && in_i.bank_valid) begin
      bank_used[in_i.bank] = 1'b1;
    end
    for (int l = 1; l < Levels; l++) begin
      if (valid[l] && !done[l]) begin
        bank_used[vrd[l].flags.bank] = 1'b1;
      end
    end
  end

  `KT_ASSERT_KNOWN(in_valid_known, in_i.valid)
  `KT_ASSERT_KNOWN(out_valid_known, vrd_valid_o)
  `KT_ASSERT(in_known, in_i.valid |-> !$isunknown({in_i.bank, in_i.bank_valid, in_i.feat}))
  `KT_ASSERT(out_known, vrd_valid_o |-> !$isunknown({vrd_o.cls, vrd_o.action, vrd_o.flags}))
  `KT_ASSERT(fixed_latency, in_i.valid |-> ##(Levels) vrd_valid_o)
  `KT_ASSERT(write_idle_bank, node_we_i |-> !bank_used[node_bank_i])
  `KT_ASSERT(no_program_result,
             vrd_valid_o && vrd_o.flags.no_program |-> vrd_o.cls == '0 && vrd_o.action == '0)
  `KT_ASSERT(write_known, node_we_i |-> !$isunknown({node_bank_i, node_idx_i, node_wdata_i}))

  `KT_COVER(cover_write_busy_other, node_we_i && bank_used[!node_bank_i])
  `KT_COVER(cover_bank_switch, in_i.valid && valid[1] && in_i.bank != vrd[1].flags.bank)
  `KT_COVER(cover_no_program, vrd_valid_o && vrd_o.flags.no_program)

endmodule
