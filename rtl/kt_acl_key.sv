// ACL key unit: the packet pass-through and one full key per frame, queued in frame order.
`include "kt_assert.svh"

module kt_acl_key
  import kt_pkg::*;
  import kt_acl_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic port_mode_i,

  // Packets in
  input  logic [KT_DATA_W-1:0] s_pkt_tdata_i,
  input  logic [KT_KEEP_W-1:0] s_pkt_tkeep_i,
  input  logic [KT_USER_W-1:0] s_pkt_tuser_i,
  input  logic                 s_pkt_tlast_i,
  input  logic                 s_pkt_tvalid_i,
  output logic                 s_pkt_tready_o,

  // Packet stream out
  output logic [KT_DATA_W-1:0] m_pkt_tdata_o,
  output logic [KT_KEEP_W-1:0] m_pkt_tkeep_o,
  output logic [KT_USER_W-1:0] m_pkt_tuser_o,
  output logic                 m_pkt_tlast_o,
  output logic                 m_pkt_tvalid_o,
  input  logic                 m_pkt_tready_i,

  // Key queue
  output logic           key_valid_o,
  input  logic           key_ready_i,
  output kt_full_key_t   key_o,
  output kt_frame_kind_e kind_o,

  output logic in_stall_o
);

  localparam int unsigned LevelW = $clog2(KA_KEY_DEPTH + 1);
  localparam int unsigned EntryW = $bits(kt_frame_kind_e) + $bits(kt_full_key_t);

  typedef struct packed {
    kt_frame_kind_e kind;
    kt_full_key_t   key;
  } entry_t;

  if (KA_KEY_DEPTH != KT_META_DEPTH) begin : g_bad_depth
    $error("the key FIFO level is read by the parser as a metadata FIFO level");
  end

  // ---------------------------------------------------------------------------
  // PARSER
  // ---------------------------------------------------------------------------
  kt_cfg_t                       cfg;
  logic                          push;
  kt_meta_t                      meta;
  logic           [KT_SET_W-1:0] meta_set;
  kt_full_key_t                  key_full;
  kt_frame_kind_e                key_kind;
  logic                          busy;
  kt_evt_t                       parser_evt;
  logic           [  LevelW-1:0] level;

  // Only the port mode matters to the full key, and no time is kept
  always_comb begin
    cfg           = '0;
    cfg.port_mode = port_mode_i;
  end

  kt_rx_parser #(
      .FullKey   (1'b1),
      .AdmitDepth(KA_ADMIT_D)
  ) u_parser (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .time_ns_i      ('0),
    .cfg_i          (cfg),
    .enable_i       (1'b1),
    .s_axis_tdata_i (s_pkt_tdata_i),
    .s_axis_tkeep_i (s_pkt_tkeep_i),
    .s_axis_tuser_i (s_pkt_tuser_i),
    .s_axis_tlast_i (s_pkt_tlast_i),
    .s_axis_tvalid_i(s_pkt_tvalid_i),
    .s_axis_tready_o(s_pkt_tready_o),
    .m_pkt_tdata_o  (m_pkt_tdata_o),
    .m_pkt_tkeep_o  (m_pkt_tkeep_o),
    .m_pkt_tuser_o  (m_pkt_tuser_o),
    .m_pkt_tlast_o  (m_pkt_tlast_o),
    .m_pkt_tvalid_o (m_pkt_tvalid_o),
    .m_pkt_tready_i (m_pkt_tready_i),
    .meta_level_i   (level),
    .meta_push_o    (push),
    .meta_o         (meta),
    .meta_set_o     (meta_set),
    .key_full_o     (key_full),
    .key_kind_o     (key_kind),
    .busy_o         (busy),
    .evt_o          (parser_evt)
  );

  // The record carries only the sequence number and port here, both also in the key
  logic unused_parser;
  assign unused_parser = ^{meta, meta_set, busy, parser_evt};

  assign in_stall_o = s_pkt_tvalid_i && !s_pkt_tready_o;

  // ---------------------------------------------------------------------------
  // KEY FIFO
  // ---------------------------------------------------------------------------
  entry_t entry_in;
  entry_t entry_out;
  logic   full;

  assign entry_in.kind = key_kind;
  assign entry_in.key  = key_full;

  kt_fifo #(
      .Width(EntryW),
      .Depth(KA_KEY_DEPTH)
  ) u_key_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (push),
    .data_i (entry_in),
    .full_o (full),
    .pop_i  (key_ready_i),
    .valid_o(key_valid_o),
    .data_o (entry_out),
    .level_o(level)
  );

  assign key_o  = entry_out.key;
  assign kind_o = entry_out.kind;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(push_has_room, push |-> !full)
  `KT_ASSERT(pop_has_key, key_ready_i |-> key_valid_o)
  `KT_ASSERT_ALWAYS(admit_bound, level <= LevelW'(KA_ADMIT_D))
  `KT_ASSERT(head_known, key_valid_o |-> !$isunknown(entry_out))
  `KT_ASSERT(
      side_key_zero,
      key_valid_o && (kind_o != KT_FRAME_IP) |-> (key_o.l4_state == KT_L4_PRESENT) && !key_o.ipv6 && (key_o.proto == '0) && (key_o.sport == '0) && (key_o.dport == '0) && (key_o.saddr == '0) && (key_o.daddr == '0))
  `KT_COVER(fifo_at_limit, level == LevelW'(KA_ADMIT_D))
  `KT_COVER(push_and_pop, push && key_ready_i)

endmodule
