// Packet pass-through and per-frame records of the policer.
`include "kt_assert.svh"

module kt_pol_join
  import kt_pkg::*;
  import kt_pol_pkg::*;
(
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic    [KT_TIME_NS_W-1:0] time_ns_i,
  input kp_cfg_t                    cfg_i,
  input logic                       hold_first_i,
  input logic                       init_done_i,

  // Packet stream in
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

  // Records
  output logic                   rec_valid_o,
  output kp_rec_t                rec_o,
  input  logic                   rec_pop_i,
  output logic                   oldest_valid_o,
  output logic    [KP_TAT_W-1:0] oldest_now_o,
  output logic                   empty_o,

  output kp_evt_t evt_o
);

  localparam int unsigned RecLevelW = $clog2(KP_REC_DEPTH + 1);
  localparam int unsigned CountW = RecLevelW + 1;
  localparam int unsigned BaseW = KP_LEN_W + 1;  // saturates at 2^KP_LEN_W
  localparam int unsigned KeepCntW = $clog2(KT_KEEP_W + 1);
  localparam int unsigned MetaLevelW = $clog2(KT_META_DEPTH + 1);
  localparam int unsigned KeyDepth = 2;
  // Sub-table 0 takes bits 10:0 of the CRC-32 and sub-table 1 bits 21:11
  localparam int unsigned KeySetW = KP_SUBS * KP_SET_W;
  // The parser pushes a key at most five cycles after the last beat, and one
  // length record can close per cycle in that time
  localparam int unsigned InfoDepth = 8;
  localparam logic [BaseW-1:0] BeatBytes = BaseW'(KT_KEEP_W);
  localparam logic [BaseW-1:0] BaseSat = BaseW'(1) << KP_LEN_W;

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                             keyed;
    logic [KP_SUBS-1:0][KP_SET_W-1:0] set;
    logic [KP_TAG_W-1:0]              tag;
  } key_t;

  typedef struct packed {
    logic [KP_LEN_W-1:0] len;
    logic                len_sat;
    logic [KP_TAT_W-1:0] now;
  } info_t;

  // ---------------------------------------------------------------------------
  // ADMISSION
  // ---------------------------------------------------------------------------
  logic                 mid_q;  // inside a frame
  logic [RecLevelW-1:0] building_q;  // frames accepted and not yet pushed
  logic [RecLevelW-1:0] rec_level;
  logic [   CountW-1:0] queued;
  logic                 admit;
  logic                 accept;
  logic                 first_accept;
  logic                 last_accept;
  logic                 rec_push;

  assign queued       = CountW'(rec_level) + CountW'(building_q);
  assign admit        = !hold_first_i && (queued < CountW'(KP_REC_DEPTH));
  assign accept       = s_pkt_tvalid_i && s_pkt_tready_o;
  assign first_accept = accept && !mid_q;
  assign last_accept  = accept && s_pkt_tlast_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mid_q      <= 1'b0;
      building_q <= '0;
    end else begin
      if (accept) begin
        mid_q <= !s_pkt_tlast_i;
      end
      case ({
        first_accept, rec_push
      })
        2'b10:   building_q <= building_q + 1'b1;
        2'b01:   building_q <= building_q - 1'b1;
        default: building_q <= building_q;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // PARSER
  // ---------------------------------------------------------------------------
  // The parser's own admission limit is set to the record queue depth, which
  // the count above reaches first, so only this unit decides admission.
  kt_cfg_t                parser_cfg;
  logic                   meta_push;
  kt_meta_t               meta;
  logic     [KeySetW-1:0] meta_set;  // one set index of each sub-table
  logic                   parser_busy;
  kt_evt_t                parser_evt;

  always_comb begin
    parser_cfg           = '0;
    parser_cfg.port_mode = cfg_i.port_mode;
    parser_cfg.key_v6    = cfg_i.key_v6;
    parser_cfg.ent_m     = ENT_M_64;
    parser_cfg.ent_n     = KT_ENT_N_W'(KT_ENT_N_MIN);
    parser_cfg.wexp      = KT_WEXP_W'(KT_WEXP_MIN);
  end

  kt_rx_parser #(
      .SetW      (KeySetW),
      .AdmitDepth(KP_REC_DEPTH)
  ) u_parser (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .time_ns_i      (time_ns_i),
    .cfg_i          (parser_cfg),
    .enable_i       (admit),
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
    .meta_level_i   (MetaLevelW'(0)),
    .meta_push_o    (meta_push),
    .meta_o         (meta),
    .meta_set_o     (meta_set),
    .key_full_o     (),
    .key_kind_o     (),
    .busy_o         (parser_busy),
    .evt_o          (parser_evt)
  );

  // Only the key fields of the parser's record are used here
  logic unused_parser;
  assign unused_parser = ^{meta.seq, meta.port, meta.no_l4, meta.parse_err, meta.set, meta.proto,
                           meta.sport, meta.dport, meta.len, meta.arrival, meta.payload,
                           meta.pay_bytes, meta.ent_m, meta.ent_n, meta.ent_thr, meta.wexp,
                           meta.bank, meta.bank_valid, parser_busy, parser_evt};

  // ---------------------------------------------------------------------------
  // TIME AND LENGTH
  // ---------------------------------------------------------------------------
  logic [KP_TAT_W-1:0] now_in;
  logic [KP_TAT_W-1:0] frame_now_q;
  logic [   BaseW-1:0] base_q;  // bytes of the frame before this beat
  logic [   BaseW-1:0] beat_base;
  logic [KP_TAT_W-1:0] beat_now;
  logic                close_q;  // a last beat was accepted in the previous cycle
  logic [   BaseW-1:0] close_base_q;
  logic [KeepCntW-1:0] close_count_q;
  logic [KP_TAT_W-1:0] close_now_q;

  assign now_in    = {time_ns_i[KP_TAT_INT_W-1:0], KP_FRAC_W'(0)};
  assign beat_base = mid_q ? base_q : '0;
  assign beat_now  = mid_q ? frame_now_q : now_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q <= 1'b0;
    end else begin
      close_q <= last_accept;
    end
  end

  // Lanes of the last beat below its first dropped lane, counted as the beat
  // comes, so that the sum and saturation of the close cycle do not follow an
  // encoder
  logic [KeepCntW-1:0] keep_count;

  always_comb begin
    keep_count = KeepCntW'(KT_KEEP_W);
    for (int j = KT_KEEP_W - 1; j >= 0; j--) begin
      if (!s_pkt_tkeep_i[j]) begin
        keep_count = KeepCntW'(j);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_accept) begin
      frame_now_q <= now_in;
    end
    if (accept) begin
      base_q <= (beat_base == BaseSat) ? BaseSat : beat_base + BeatBytes;
    end
    if (last_accept) begin
      close_base_q  <= beat_base;
      close_count_q <= keep_count;
      close_now_q   <= beat_now;
    end
  end

  logic  [BaseW-1:0] frame_bytes;
  info_t             info_new;

  assign frame_bytes = close_base_q + BaseW'(close_count_q);

  always_comb begin
    info_new.len_sat = (frame_bytes > BaseW'(KP_LEN_MAX));
    info_new.len     = info_new.len_sat ? KP_LEN_W'(KP_LEN_MAX) : frame_bytes[KP_LEN_W-1:0];
    info_new.now     = close_now_q;
  end

  // ---------------------------------------------------------------------------
  // PAIRING
  // ---------------------------------------------------------------------------
  // The key of a frame arrives from the parser before or after its length,
  // and both come in frame order. Whichever comes second completes the record
  // in its own cycle.
  key_t key_new, key_head, key_fifo_head;
  info_t info_head, info_fifo_head;
  logic key_valid, info_valid;
  logic key_ready, info_ready;
  logic key_push, info_push;
  logic key_pop, info_pop;
  logic [ $clog2(KeyDepth+1)-1:0] key_level;
  logic [$clog2(InfoDepth+1)-1:0] info_level;
  logic key_full, info_full;

  always_comb begin
    key_new.keyed = meta.keyed;
    key_new.set   = meta_set;
    key_new.tag   = meta.tag;
  end

  assign key_ready  = key_valid || meta_push;
  assign info_ready = info_valid || close_q;
  assign key_head   = key_valid ? key_fifo_head : key_new;
  assign info_head  = info_valid ? info_fifo_head : info_new;
  assign rec_push   = key_ready && info_ready;
  assign key_pop    = rec_push && key_valid;
  assign info_pop   = rec_push && info_valid;
  assign key_push   = meta_push && !(rec_push && !key_valid);
  assign info_push  = close_q && !(rec_push && !info_valid);

  kt_fifo #(
      .Width($bits(key_t)),
      .Depth(KeyDepth)
  ) u_key_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (key_push),
    .data_i (key_new),
    .full_o (key_full),
    .pop_i  (key_pop),
    .valid_o(key_valid),
    .data_o (key_fifo_head),
    .level_o(key_level)
  );

  kt_fifo #(
      .Width($bits(info_t)),
      .Depth(InfoDepth)
  ) u_info_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (info_push),
    .data_i (info_new),
    .full_o (info_full),
    .pop_i  (info_pop),
    .valid_o(info_valid),
    .data_o (info_fifo_head),
    .level_o(info_level)
  );

  logic unused_levels;
  assign unused_levels = ^{key_level, info_level};

  // ---------------------------------------------------------------------------
  // RECORD QUEUE
  // ---------------------------------------------------------------------------
  kp_rec_t rec_new;
  logic    rec_full;

  always_comb begin
    rec_new.keyed   = key_head.keyed;
    rec_new.set     = key_head.set;
    rec_new.tag     = key_head.tag;
    rec_new.len     = info_head.len;
    rec_new.len_sat = info_head.len_sat;
    rec_new.now     = info_head.now;
  end

  kt_fifo #(
      .Width($bits(kp_rec_t)),
      .Depth(KP_REC_DEPTH)
  ) u_rec_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (rec_push),
    .data_i (rec_new),
    .full_o (rec_full),
    .pop_i  (rec_pop_i),
    .valid_o(rec_valid_o),
    .data_o (rec_o),
    .level_o(rec_level)
  );

  // ---------------------------------------------------------------------------
  // OLDEST FRAME AND DRAIN
  // ---------------------------------------------------------------------------
  // Queued records are older than closed frames waiting for their key, which
  // are older than the frame on the bus. A frame whose first beat is accepted
  // this cycle shows from the next one.
  always_comb begin
    oldest_valid_o = 1'b1;
    if (rec_valid_o) begin
      oldest_now_o = rec_o.now;
    end else if (info_valid) begin
      oldest_now_o = info_fifo_head.now;
    end else if (close_q) begin
      oldest_now_o = close_now_q;
    end else begin
      oldest_now_o   = frame_now_q;
      oldest_valid_o = mid_q;
    end
  end

  assign empty_o = (building_q == '0) && !rec_valid_o;

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    evt_o          = '0;
    evt_o.in_stall = s_pkt_tvalid_i && !s_pkt_tready_o && init_done_i;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(first_admitted, first_accept |-> admit)
  `KT_ASSERT(hold_blocks_first, hold_first_i && !mid_q |-> !s_pkt_tready_o)
  `KT_ASSERT_ALWAYS(queue_bound, queued <= CountW'(KP_REC_DEPTH))
  `KT_ASSERT(push_owned, rec_push |-> (building_q != '0))
  `KT_ASSERT(rec_room, rec_push |-> !rec_full)
  `KT_ASSERT(key_room, key_push |-> !key_full)
  `KT_ASSERT(info_room, info_push |-> !info_full)
  `KT_ASSERT_ALWAYS(one_side_waits, !(key_valid && info_valid))
  `KT_ASSERT(pop_valid, rec_pop_i |-> rec_valid_o)
  `KT_ASSERT(rec_hold, rec_valid_o && !rec_pop_i |=> rec_valid_o && $stable(rec_o))
  `KT_ASSERT(pkt_hold, m_pkt_tvalid_o && !m_pkt_tready_i |=> m_pkt_tvalid_o && $stable
                       ({m_pkt_tdata_o, m_pkt_tkeep_o, m_pkt_tuser_o, m_pkt_tlast_o}))
  `KT_ASSERT(rec_known, rec_valid_o |-> !$isunknown(rec_o))
  `KT_ASSERT_KNOWN(ready_known, {s_pkt_tready_o, m_pkt_tvalid_o, rec_valid_o, empty_o,
                                 oldest_valid_o})
  `KT_COVER(queue_full, s_pkt_tvalid_i && !mid_q && !hold_first_i && !admit)
  `KT_COVER(key_first, key_valid)
  `KT_COVER(len_saturated, rec_push && rec_new.len_sat)

endmodule
