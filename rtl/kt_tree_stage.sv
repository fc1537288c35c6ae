// One level of the classification tree: node read, feature compare and step.
`include "kt_assert.svh"

module kt_tree_stage
  import kt_pkg::*;
#(
  parameter  int unsigned Level = 0,
  localparam int unsigned PosW  = KT_TREE_LEVELS - 1,   // node position in its level
  localparam int unsigned FeatW = int'(FEAT_FLAGS) + 1  // features a node can select
) (
  input logic clk_i,
  input logic rst_ni,

  // Node write and read-back
  input  logic                we_i,
  input  logic                wbank_i,
  input  logic     [PosW-1:0] wpos_i,
  input  kt_node_t            wdata_i,
  input  logic                rbank_i,
  input  logic     [PosW-1:0] rpos_i,
  output kt_node_t            rdata_o,

  // Packet in
  input logic                                     valid_i,
  input logic                                     done_i,
  input logic        [ PosW-1:0]                  pos_i,
  input logic        [FeatW-1:0][KT_SAMPLE_W-1:0] feat_i,
  input kt_verdict_t                              vrd_i,

  // Packet out, one cycle later
  output logic                                     valid_o,
  output logic                                     done_o,
  output logic        [ PosW-1:0]                  pos_o,
  output logic        [FeatW-1:0][KT_SAMPLE_W-1:0] feat_o,
  output kt_verdict_t                              vrd_o
);

  localparam int unsigned SelW = (Level > 0) ? Level : 1;
  localparam int unsigned LeafW = KT_CLASS_W + KT_ACTION_W;  // {action, class}
  localparam bit LastLevel = (Level == KT_TREE_LEVELS - 1);
  localparam bit PassFeat = (Level + 2 < KT_TREE_LEVELS);

  // ---------------------------------------------------------------------------
  // NODES (two banks)
  // ---------------------------------------------------------------------------
  kt_node_t [1:0] bank_node, bank_rdata;
  logic [SelW-1:0] wsel, rsel, sel;

  if (Level > 0) begin : g_sel
    assign wsel = wpos_i[SelW-1:0];
    assign rsel = rpos_i[SelW-1:0];
    assign sel  = pos_i[SelW-1:0];
  end else begin : g_sel_root
    assign wsel = '0;
    assign rsel = '0;
    assign sel  = '0;
  end

  // Positions above this level's width are zero
  if (Level < PosW) begin : g_pos_high
    logic unused_pos;
    assign unused_pos = ^{wpos_i[PosW-1:Level], rpos_i[PosW-1:Level], pos_i[PosW-1:Level]};

    `KT_ASSERT(write_in_range, we_i |-> wpos_i[PosW-1:Level] == '0)
  end

  // Each bank is an array of its own, so none exceeds the flop limit.
  // The root level gets a spare slot that is never written, so its one-bit
  // select stays in range. Every node of the last level is a leaf, so only
  // its class and action are stored, and walk and read-back both see a leaf
  // with FSEL and the upper threshold bits zero.
  if (LastLevel) begin : g_leaf_nodes
    logic unused_wdata;
    assign unused_wdata = ^{wdata_i.leaf, wdata_i.fsel, wdata_i.thr[KT_THR_W-1:LeafW]};

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic [LeafW-1:0] nodes_q[1 << SelW];

      always_ff @(posedge clk_i) begin
        if (we_i && wbank_i == 1'(b)) begin
          nodes_q[wsel] <= wdata_i.thr[LeafW-1:0];
        end
      end

      always_comb begin
        bank_node[b]       = '0;
        bank_node[b].leaf  = 1'b1;
        bank_node[b].thr   = KT_THR_W'(nodes_q[sel]);
        bank_rdata[b]      = '0;
        bank_rdata[b].leaf = 1'b1;
        bank_rdata[b].thr  = KT_THR_W'(nodes_q[rsel]);
      end
    end
  end else begin : g_test_nodes
    for (genvar b = 0; b < 2; b++) begin : g_bank
      kt_node_t nodes_q[1 << SelW];

      always_ff @(posedge clk_i) begin
        if (we_i && wbank_i == 1'(b)) begin
          nodes_q[wsel] <= wdata_i;
        end
      end

      assign bank_node[b]  = nodes_q[sel];
      assign bank_rdata[b] = nodes_q[rsel];
    end
  end

  assign rdata_o = bank_rdata[rbank_i];

  // ---------------------------------------------------------------------------
  // STEP
  // ---------------------------------------------------------------------------
  kt_node_t                      node;
  logic        [KT_SAMPLE_W-1:0] feature;
  logic                          take_high;
  logic                          leaf;
  kt_verdict_t                   vrd;

  assign node = bank_node[vrd_i.flags.bank];
  assign leaf = node.leaf;

  if (LastLevel) begin : g_no_compare
    logic unused_feat;
    assign unused_feat = ^feat_i;
    assign feature     = '0;
    assign take_high   = 1'b0;
  end else begin : g_compare
    always_comb begin
      feature = '0;
      for (int f = 0; f < FeatW; f++) begin
        if (node.fsel == KT_FSEL_W'(f)) begin
          feature = feat_i[f];
        end
      end
    end

    assign take_high = (feature >= node.thr);
  end

  always_comb begin
    vrd = vrd_i;
    if (!done_i && leaf) begin
      vrd.cls    = node.thr[KT_CLASS_W-1:0];
      vrd.action = node.thr[KT_CLASS_W+:KT_ACTION_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    done_o <= done_i || leaf;
    vrd_o  <= vrd;
  end

  // The last level passes no position on, and the level before it no features
  if (LastLevel) begin : g_tail
    logic unused_step;
    assign unused_step = take_high;
    assign pos_o = '0;
  end else begin : g_pass
    always_ff @(posedge clk_i) begin
      pos_o <= PosW'({sel, take_high});
    end
  end

  if (PassFeat) begin : g_feat
    always_ff @(posedge clk_i) begin
      feat_o <= feat_i;
    end
  end else begin : g_feat_end
    assign feat_o = '0;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT_KNOWN(valid_known, valid_o)
  `KT_ASSERT(node_known, valid_i && !done_i |-> !$isunknown(node))
  `KT_ASSERT(last_done, valid_o && LastLevel |-> done_o)

  `KT_COVER(cover_leaf, valid_i && !done_i && node.leaf)
  `KT_COVER(cover_equal, valid_i && !done_i && !leaf && feature == node.thr)

endmodule
