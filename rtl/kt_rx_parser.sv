// Receive parser that forwards every beat and builds one metadata record per packet.
`include "kt_assert.svh"

module kt_rx_parser
  import kt_pkg::*;
#(
  parameter int unsigned SetW = KT_SET_W,  // width of meta_set_o
  parameter int unsigned AdmitDepth = KT_ADMIT_D,  // packets accepted and not yet pushed
  parameter bit FullKey = 1'b0,  // push the full key of the ACL in place of the record
  localparam int unsigned MetaLevelW = $clog2(KT_META_DEPTH + 1)
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic    [KT_TIME_NS_W-1:0] time_ns_i,
  input kt_cfg_t                    cfg_i,
  input logic                       enable_i,

  // Receive stream
  input  logic [KT_DATA_W-1:0] s_axis_tdata_i,
  input  logic [KT_KEEP_W-1:0] s_axis_tkeep_i,
  input  logic [KT_USER_W-1:0] s_axis_tuser_i,
  input  logic                 s_axis_tlast_i,
  input  logic                 s_axis_tvalid_i,
  output logic                 s_axis_tready_o,

  // Packet stream out
  output logic [KT_DATA_W-1:0] m_pkt_tdata_o,
  output logic [KT_KEEP_W-1:0] m_pkt_tkeep_o,
  output logic [KT_USER_W-1:0] m_pkt_tuser_o,
  output logic                 m_pkt_tlast_o,
  output logic                 m_pkt_tvalid_o,
  input  logic                 m_pkt_tready_i,

  // Metadata records
  input  logic     [MetaLevelW-1:0] meta_level_i,
  output logic                      meta_push_o,
  output kt_meta_t                  meta_o,
  output logic     [      SetW-1:0] meta_set_o,    // set index of meta_o at full width

  // Full key, with meta_push_o when FullKey is set
  output kt_full_key_t   key_full_o,
  output kt_frame_kind_e key_kind_o,

  output logic    busy_o,
  output kt_evt_t evt_o
);

  localparam int unsigned BeatIdxW = 3;  // wraps, every record closes by beat 5
  localparam int unsigned QuadW = 6;  // header offsets as 4*quad + 2 bytes
  localparam int unsigned PosW = 8;  // byte position within the parsed head
  localparam int unsigned FrameLenW = 9;
  localparam int unsigned KeepCntW = $clog2(KT_KEEP_W + 1);
  localparam int unsigned BuildW = $clog2(AdmitDepth + 1);
  localparam int unsigned AdmitW = ((BuildW > MetaLevelW) ? BuildW : MetaLevelW) + 1;
  localparam int unsigned IpLenW = KT_SAMPLE_W + 1;  // signed
  localparam int unsigned SliceW = KT_USER_W + 1 + KT_KEEP_W + KT_DATA_W;
  localparam int unsigned KeyBytes = 38;
  localparam int unsigned AddrBytes = KT_ADDR_W / 8;
  localparam int unsigned PortBytes = 4;

  // Protocol numbers
  localparam logic [15:0] TpidCtag = 16'h8100;
  localparam logic [15:0] TpidStag = 16'h88A8;
  localparam logic [15:0] EtherIpv4 = 16'h0800;
  localparam logic [15:0] EtherIpv6 = 16'h86DD;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [3:0] VersionIpv4 = 4'd4;
  localparam logic [3:0] VersionIpv6 = 4'd6;
  localparam logic [3:0] MinHdrWords = 4'd5;  // IPv4 IHL and TCP data offset
  localparam logic [QuadW-1:0] EthQuad = QuadW'(3);  // IP header at byte 14
  localparam logic [QuadW-1:0] Ipv6HdrQuads = QuadW'(10);
  localparam logic [QuadW-1:0] UdpHdrQuads = QuadW'(2);
  localparam logic [QuadW-1:0] TcpOffsetQuad = QuadW'(3);  // data offset at L4 byte 12
  localparam logic [QuadW-1:0] Ipv4AddrQuad = QuadW'(3);  // addresses at IP byte 12
  localparam logic [QuadW-1:0] Ipv6AddrQuad = QuadW'(2);  // addresses at IP byte 8
  localparam logic [KT_SAMPLE_W:0] Ipv6HdrBytes = (KT_SAMPLE_W + 1)'(40);

  // ---------------------------------------------------------------------------
  // TYPES
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KT_PORT_W-1:0]   port;
    logic                   key_v6;
    kt_ent_m_e              ent_m;
    logic [KT_ENT_N_W-1:0]  ent_n;
    logic [KT_SAMPLE_W-1:0] ent_thr;
    logic [KT_WEXP_W-1:0]   wexp;
    logic                   bank;
    logic                   bank_valid;
    logic [KT_TIME_W-1:0]   arrival;
    logic [KT_SEQ_W-1:0]    seq;
  } pkt_info_t;

  typedef struct packed {
    logic                 first;
    logic                 last;
    logic [BeatIdxW-1:0]  idx;
    logic [KT_DATA_W-1:0] data;
  } beat_t;

  typedef struct packed {
    logic                 fault;      // TKEEP not allowed on this beat
    logic [FrameLenW-1:0] frame_len;  // frame bytes if this beat is the last
  } beat_stat_t;

  typedef struct packed {
    logic [QuadW-1:0] l3_quad;
    logic             ipv4;
    logic             ipv6;
  } eth_t;

  typedef struct packed {
    logic                   hdr_err;      // version or IHL check failed
    logic                   tcp;
    logic                   l4;           // TCP or UDP header follows
    logic [KT_PROTO_W-1:0]  proto;
    logic [QuadW-1:0]       l4_quad;
    logic [QuadW-1:0]       offset_quad;  // TCP data offset byte
    logic [QuadW-1:0]       addr_quad;
    logic [KT_SAMPLE_W-1:0] len;
    logic                   len_sat;
    logic [IpLenW-1:0]      ip_payload;   // IP payload bytes, may be negative
  } ip_t;

  typedef struct packed {
    logic [3:0]              data_offset;
    logic                    offset_err;
    logic                    l4_ok;
    logic [QuadW-1:0]        pay_quad;
    logic [PosW-1:0]         hdr_end;      // end of the last header needed
    logic [KT_WIN_CNT_W-1:0] pay_want;     // payload bytes the window needs
  } l4_t;

  typedef struct packed {
    beat_t                beat;
    logic [KT_KEEP_W-1:0] keep;
    pkt_info_t            info;
  } in_stage_t;

  typedef struct packed {
    beat_t      beat;
    beat_stat_t stat;
    pkt_info_t  info;
    eth_t       eth;
  } eth_stage_t;

  typedef struct packed {
    beat_t      beat;
    beat_stat_t stat;
    pkt_info_t  info;
    eth_t       eth;
    ip_t        ip;
  } ip_stage_t;

  typedef struct packed {
    beat_t                  beat;
    beat_stat_t             stat;
    pkt_info_t              info;
    logic                   ipv4;
    logic                   ipv6;
    logic                   hdr_err;
    logic [KT_PROTO_W-1:0]  proto;
    logic [QuadW-1:0]       l4_quad;
    logic [QuadW-1:0]       addr_quad;
    logic [KT_SAMPLE_W-1:0] len;
    logic                   len_sat;
    l4_t                    l4;
  } l4_stage_t;

  typedef struct packed {
    pkt_info_t                    info;
    logic                         ipv4;
    logic                         ipv6;
    logic                         l4;         // TCP or UDP header follows
    logic                         ip_good;    // IP header checked and whole
    logic                         l4_good;    // TCP or UDP header checked and whole
    logic                         parse_err;
    logic [KT_PROTO_W-1:0]        proto;
    logic [KT_SAMPLE_W-1:0]       len;
    logic                         len_sat;
    logic [KT_WIN_CNT_W-1:0]      pay_bytes;
    logic [2*AddrBytes-1:0][7:0]  addr;       // source then destination
    logic [PortBytes-1:0][7:0]    ports;
    logic [KT_WIN_BYTES-1:0][7:0] payload;
  } rec_t;

  function automatic logic [7:0] lane(logic [KT_DATA_W-1:0] data, int unsigned index);
    return data[8*index+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // ADMISSION AND INPUT
  // ---------------------------------------------------------------------------
  logic                     active_q;  // low in reset and the cycle after
  logic                     mid_q;  // inside a packet
  logic      [BeatIdxW-1:0] beat_cnt_q;
  logic      [KT_SEQ_W-1:0] seq_q;
  logic      [  BuildW-1:0] building_q;  // packets accepted and not yet pushed
  logic      [  AdmitW-1:0] admit_sum;
  logic                     admit_ok;
  logic                     slice_ready;
  logic                     accept;
  logic                     first_accept;
  pkt_info_t                info_new;

  assign admit_sum = AdmitW'(meta_level_i) + AdmitW'(building_q);
  assign admit_ok = enable_i && (admit_sum < AdmitW'(AdmitDepth));
  assign s_axis_tready_o = active_q && slice_ready && (mid_q || admit_ok);
  assign accept = s_axis_tvalid_i && s_axis_tready_o;
  assign first_accept = accept && !mid_q;
  assign busy_o = (building_q != '0) || first_accept;

  always_comb begin
    info_new            = '0;
    info_new.port       = cfg_i.port_mode ? s_axis_tuser_i : '0;
    info_new.key_v6     = cfg_i.key_v6;
    info_new.ent_m      = cfg_i.ent_m;
    info_new.ent_n      = cfg_i.ent_n;
    info_new.ent_thr    = cfg_i.ent_thr;
    info_new.wexp       = cfg_i.wexp;
    info_new.bank       = cfg_i.bank;
    info_new.bank_valid = cfg_i.bank_valid;
    info_new.arrival    = KT_TIME_W'(time_ns_i >> cfg_i.tscale);
    info_new.seq        = seq_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      mid_q      <= 1'b0;
      beat_cnt_q <= '0;
      seq_q      <= '0;
      building_q <= '0;
    end else begin
      active_q <= 1'b1;
      if (accept) begin
        mid_q <= !s_axis_tlast_i;
        beat_cnt_q <= s_axis_tlast_i ? '0 : beat_cnt_q + 1'b1;
      end
      if (first_accept) begin
        seq_q <= seq_q + 1'b1;
      end
      // One sum rather than a case on both events, because the case gave the
      // synthesis reference an unreachable X arm
      building_q <= building_q + BuildW'(first_accept) - BuildW'(meta_push_o);
    end
  end

  // ---------------------------------------------------------------------------
  // PACKET STREAM
  // ---------------------------------------------------------------------------
  logic [SliceW-1:0] slice_out;

  kt_axis_slice #(
      .Width(SliceW)
  ) u_slice (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .s_data_i ({s_axis_tuser_i, s_axis_tlast_i, s_axis_tkeep_i, s_axis_tdata_i}),
    .s_valid_i(accept),
    .s_ready_o(slice_ready),
    .m_data_o (slice_out),
    .m_valid_o(m_pkt_tvalid_o),
    .m_ready_i(m_pkt_tready_i)
  );

  assign {m_pkt_tuser_o, m_pkt_tlast_o, m_pkt_tkeep_o, m_pkt_tdata_o} = slice_out;

  // ---------------------------------------------------------------------------
  // STAGE REGISTERS
  // ---------------------------------------------------------------------------
  // Beats move down one stage per cycle and never stall. Each stage keeps the
  // fields it computed for the packet now passing it, so later beats of that
  // packet find them in the stage's own register.
  logic in_valid_q, eth_valid_q, ip_valid_q, l4_valid_q;
  in_stage_t in_q;
  eth_stage_t eth_d, eth_q;
  ip_stage_t ip_d, ip_q;
  l4_stage_t l4_d, l4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      eth_valid_q <= 1'b0;
      ip_valid_q  <= 1'b0;
      l4_valid_q  <= 1'b0;
    end else begin
      in_valid_q  <= accept;
      eth_valid_q <= in_valid_q;
      ip_valid_q  <= eth_valid_q;
      l4_valid_q  <= ip_valid_q;
    end
  end

  // The input register loads on TVALID, not on the handshake, to keep the
  // admission logic off its enables. A beat that waits is held stable and
  // loaded again in the cycle it is accepted.
  always_ff @(posedge clk_i) begin
    if (s_axis_tvalid_i) begin
      in_q.beat.first <= !mid_q;
      in_q.beat.last  <= s_axis_tlast_i;
      in_q.beat.idx   <= beat_cnt_q;
      in_q.beat.data  <= s_axis_tdata_i;
      in_q.keep       <= s_axis_tkeep_i;
      if (!mid_q) begin
        in_q.info <= info_new;
      end
    end
    if (in_valid_q) begin
      eth_q <= eth_d;
    end
    if (eth_valid_q) begin
      ip_q <= ip_d;
    end
    if (ip_valid_q) begin
      l4_q <= l4_d;
    end
  end

  // ---------------------------------------------------------------------------
  // ETHERNET AND TKEEP
  // ---------------------------------------------------------------------------
  logic [15:0] type_outer, type_inner, type_third, ethertype;
  logic vlan_outer, vlan_inner;
  logic                keep_gap;
  logic [KeepCntW-1:0] keep_count;
  eth_t                eth_new;

  assign type_outer = {lane(in_q.beat.data, 12), lane(in_q.beat.data, 13)};
  assign type_inner = {lane(in_q.beat.data, 16), lane(in_q.beat.data, 17)};
  assign type_third = {lane(in_q.beat.data, 20), lane(in_q.beat.data, 21)};
  assign vlan_outer = (type_outer == TpidCtag) || (type_outer == TpidStag);
  assign vlan_inner = vlan_outer && ((type_inner == TpidCtag) || (type_inner == TpidStag));

  always_comb begin
    if (vlan_inner) begin
      ethertype = type_third;
    end else if (vlan_outer) begin
      ethertype = type_inner;
    end else begin
      ethertype = type_outer;
    end
    eth_new.l3_quad = EthQuad + QuadW'(vlan_outer) + QuadW'(vlan_inner);
    eth_new.ipv4    = (ethertype == EtherIpv4);
    eth_new.ipv6    = (ethertype == EtherIpv6);
  end

  // A last beat keeps lanes 0 to n-1 with n >= 1, any other beat keeps all.
  // The frame length counts the kept lanes below the first dropped one.
  assign keep_gap = |(in_q.keep[KT_KEEP_W-1:1] & ~in_q.keep[KT_KEEP_W-2:0]);

  always_comb begin
    keep_count = KeepCntW'(KT_KEEP_W);
    for (int j = KT_KEEP_W - 1; j >= 0; j--) begin
      if (!in_q.keep[j]) begin
        keep_count = KeepCntW'(j);
      end
    end
  end

  always_comb begin
    eth_d.beat = in_q.beat;
    eth_d.info = in_q.info;
    eth_d.eth = in_q.beat.first ? eth_new : eth_q.eth;
    eth_d.stat.frame_len = FrameLenW'({in_q.beat.idx, 5'b0}) + FrameLenW'(keep_count);
    if (in_q.beat.last) begin
      eth_d.stat.fault = !in_q.keep[0] || keep_gap;
    end else begin
      eth_d.stat.fault = !(&in_q.keep);
    end
  end

  // ---------------------------------------------------------------------------
  // IP HEADER
  // ---------------------------------------------------------------------------
  logic [9:0][7:0] ip_hdr;  // IP header bytes 0 to 9
  logic [3:0] ip_version, ihl, ihl_used;
  logic [15:0] v4_total, v6_payload;
  logic [         12:0] frag_offset;
  logic [KT_SAMPLE_W:0] v6_len;
  logic                 len_seen;
  logic                 l4_allowed;
  logic [     PosW-1:0] l3_pos;
  logic [     PosW-1:0] len_end;
  ip_t                  ip_new;

  always_comb begin
    for (int unsigned i = 0; i < 10; i++) begin
      case (eth_q.eth.l3_quad)
        EthQuad + QuadW'(1): ip_hdr[i] = lane(eth_q.beat.data, 18 + i);
        EthQuad + QuadW'(2): ip_hdr[i] = lane(eth_q.beat.data, 22 + i);
        default:             ip_hdr[i] = lane(eth_q.beat.data, 14 + i);
      endcase
    end
  end

  // Type of service, flags and TTL are not used
  logic unused_ip_hdr;
  assign unused_ip_hdr = ^{ip_hdr[1], ip_hdr[6][7:5], ip_hdr[8]};

  assign ip_version    = ip_hdr[0][7:4];
  assign ihl           = ip_hdr[0][3:0];
  // An IHL below 5 fails the check, and the header then counts at its nominal
  // 20 bytes for the record's last beat
  assign ihl_used      = (ihl < MinHdrWords) ? MinHdrWords : ihl;
  assign v4_total      = {ip_hdr[2], ip_hdr[3]};
  assign frag_offset   = {ip_hdr[6][4:0], ip_hdr[7]};
  assign v6_payload    = {ip_hdr[4], ip_hdr[5]};
  assign v6_len        = {1'b0, v6_payload} + Ipv6HdrBytes;
  assign l3_pos        = {eth_q.eth.l3_quad, 2'b10};

  // The length field is lost only when the frame ends inside beat 0
  always_comb begin
    len_end  = l3_pos + (eth_q.eth.ipv6 ? PosW'(6) : PosW'(4));
    len_seen = !eth_q.beat.last || (eth_q.stat.frame_len >= FrameLenW'(len_end));
  end

  always_comb begin
    ip_new = '0;
    if (eth_q.eth.ipv4) begin
      ip_new.hdr_err     = (ip_version != VersionIpv4) || (ihl < MinHdrWords);
      ip_new.proto       = ip_hdr[9];
      ip_new.l4_quad     = eth_q.eth.l3_quad + QuadW'(ihl_used);
      ip_new.offset_quad = eth_q.eth.l3_quad + QuadW'(ihl_used) + TcpOffsetQuad;
      ip_new.addr_quad   = eth_q.eth.l3_quad + Ipv4AddrQuad;
      ip_new.len         = len_seen ? v4_total : '0;
      ip_new.ip_payload  = {1'b0, v4_total} - IpLenW'({ihl_used, 2'b00});
    end else if (eth_q.eth.ipv6) begin
      ip_new.hdr_err     = (ip_version != VersionIpv6);
      ip_new.proto       = ip_hdr[6];
      ip_new.l4_quad     = eth_q.eth.l3_quad + Ipv6HdrQuads;
      ip_new.offset_quad = eth_q.eth.l3_quad + Ipv6HdrQuads + TcpOffsetQuad;
      ip_new.addr_quad   = eth_q.eth.l3_quad + Ipv6AddrQuad;
      ip_new.len         = !len_seen ? '0 : v6_len[KT_SAMPLE_W] ? '1 : v6_len[KT_SAMPLE_W-1:0];
      ip_new.len_sat     = len_seen && v6_len[KT_SAMPLE_W];
      ip_new.ip_payload  = {1'b0, v6_payload};
    end
    l4_allowed = eth_q.eth.ipv6 || (eth_q.eth.ipv4 && (frag_offset == '0));
    ip_new.tcp = l4_allowed && (ip_new.proto == ProtoTcp);
    ip_new.l4  = l4_allowed && ((ip_new.proto == ProtoTcp) || (ip_new.proto == ProtoUdp));
  end

  always_comb begin
    ip_d.beat = eth_q.beat;
    ip_d.stat = eth_q.stat;
    ip_d.info = eth_q.info;
    ip_d.eth  = eth_q.eth;
    ip_d.ip   = eth_q.beat.first ? ip_new : ip_q.ip;
  end

  // ---------------------------------------------------------------------------
  // L4 HEADER
  // ---------------------------------------------------------------------------
  logic [BeatIdxW-1:0] offset_beat;
  logic [         3:0] offset_nibble;
  logic [         3:0] data_offset;
  logic [         3:0] offset_used;
  logic [   QuadW-1:0] l4_hdr_quads;
  logic [  IpLenW-1:0] l4_payload;
  logic                offset_err;
  logic                l4_ok;
  l4_t                 l4_new;

  assign offset_beat = BeatIdxW'(ip_q.ip.offset_quad >> 3);

  always_comb begin
    offset_nibble = ip_q.beat.data[8*2+4+:4];
    for (int unsigned k = 1; k < 8; k++) begin
      if (ip_q.ip.offset_quad[2:0] == 3'(k)) begin
        offset_nibble = ip_q.beat.data[8*(4*k+2)+4+:4];
      end
    end
  end

  // Until its byte arrives the data offset reads 0. A header that fails its
  // check counts at its nominal 20 bytes, so the record waits for them, and
  // never for bytes whose position the missing offset would decide.
  always_comb begin
    data_offset = ip_q.beat.first ? 4'd0 : l4_q.l4.data_offset;
    if (ip_q.beat.idx == offset_beat) begin
      data_offset = offset_nibble;
    end
  end

  assign offset_err   = ip_q.ip.tcp && (data_offset < MinHdrWords);
  assign offset_used  = offset_err ? MinHdrWords : data_offset;
  assign l4_hdr_quads = ip_q.ip.tcp ? QuadW'(offset_used) : UdpHdrQuads;
  assign l4_payload   = ip_q.ip.ip_payload - IpLenW'({l4_hdr_quads, 2'b00});
  assign l4_ok        = ip_q.ip.l4 && !ip_q.ip.hdr_err && !offset_err;

  always_comb begin
    l4_new.data_offset = data_offset;
    l4_new.offset_err  = offset_err;
    l4_new.l4_ok       = l4_ok;
    l4_new.pay_quad    = ip_q.ip.l4_quad + l4_hdr_quads;
    if (!l4_ok || l4_payload[IpLenW-1]) begin
      l4_new.pay_want = '0;
    end else if (l4_payload[IpLenW-2:KT_WIN_CNT_W-1] != '0) begin
      l4_new.pay_want = KT_WIN_CNT_W'(KT_WIN_BYTES);
    end else begin
      l4_new.pay_want = l4_payload[KT_WIN_CNT_W-1:0];
    end
    if (!ip_q.eth.ipv4 && !ip_q.eth.ipv6) begin
      l4_new.hdr_end = {ip_q.eth.l3_quad, 2'b10};
    end else if (ip_q.ip.hdr_err || !ip_q.ip.l4) begin
      l4_new.hdr_end = {ip_q.ip.l4_quad, 2'b10};
    end else begin
      l4_new.hdr_end = {l4_new.pay_quad, 2'b10};
    end
  end

  always_comb begin
    l4_d.beat      = ip_q.beat;
    l4_d.stat      = ip_q.stat;
    l4_d.info      = ip_q.info;
    l4_d.ipv4      = ip_q.eth.ipv4;
    l4_d.ipv6      = ip_q.eth.ipv6;
    l4_d.hdr_err   = ip_q.ip.hdr_err;
    l4_d.proto     = ip_q.ip.proto;
    l4_d.l4_quad   = ip_q.ip.l4_quad;
    l4_d.addr_quad = ip_q.ip.addr_quad;
    l4_d.len       = ip_q.ip.len;
    l4_d.len_sat   = ip_q.ip.len_sat;
    l4_d.l4        = l4_new;
  end

  // ---------------------------------------------------------------------------
  // RECORD
  // ---------------------------------------------------------------------------
  // The record closes at the beat that holds the last byte it needs, or at
  // TLAST. It then stays frozen until the next packet's first beat gets here,
  // which is never earlier than the cycle after, so the push reads it directly.
  logic rec_done_q;
  logic push_q;
  logic fault_q;
  rec_t rec_q;
  logic rec_active;
  logic [FrameLenW-1:0] need_end, beat_end;
  logic [        PosW-1:0]      pay_pos;
  logic                         closes;
  logic                         truncated;
  logic                         ip_whole;
  logic                         fault_any;
  logic                         parse_err;
  logic [KT_WIN_CNT_W-1:0]      pay_bytes;
  logic [ 2*AddrBytes-1:0][7:0] addr_d;
  logic [   PortBytes-1:0][7:0] ports_d;
  logic [KT_WIN_BYTES-1:0][7:0] payload_d;
  logic                         late_keep;

  assign rec_active = l4_valid_q && (l4_q.beat.first || !rec_done_q);
  assign pay_pos    = {l4_q.l4.pay_quad, 2'b10};
  assign need_end   = FrameLenW'(l4_q.l4.hdr_end) + FrameLenW'(l4_q.l4.pay_want);
  assign beat_end   = {(BeatIdxW + 1)'(l4_q.beat.idx) + 1'b1, 5'b0};
  assign closes     = l4_q.beat.last || (need_end <= beat_end);
  assign truncated  = l4_q.beat.last && (l4_q.stat.frame_len < FrameLenW'(l4_q.l4.hdr_end));
  assign ip_whole   = !l4_q.beat.last || (l4_q.stat.frame_len >= FrameLenW'({l4_q.l4_quad, 2'b10}));
  assign fault_any  = (!l4_q.beat.first && fault_q) || l4_q.stat.fault;
  assign parse_err  = fault_any || truncated || l4_q.hdr_err || l4_q.l4.offset_err;
  assign late_keep  = l4_valid_q && !l4_q.beat.first && rec_done_q && l4_q.stat.fault;

  always_comb begin
    if (parse_err || !l4_q.l4.l4_ok) begin
      pay_bytes = '0;
    end else if (l4_q.beat.last && (l4_q.stat.frame_len < need_end)) begin
      pay_bytes = KT_WIN_CNT_W'(l4_q.stat.frame_len - FrameLenW'(pay_pos));
    end else begin
      pay_bytes = l4_q.l4.pay_want;
    end
  end

  kt_rx_window #(
      .Bytes(2 * AddrBytes)
  ) u_addr_window (
    .beat_i  (l4_q.beat.data),
    .idx_i   (l4_q.beat.idx),
    .quad_i  (l4_q.addr_quad),
    .window_i(rec_q.addr),
    .window_o(addr_d)
  );

  kt_rx_window #(
      .Bytes(PortBytes)
  ) u_port_window (
    .beat_i  (l4_q.beat.data),
    .idx_i   (l4_q.beat.idx),
    .quad_i  (l4_q.l4_quad),
    .window_i(rec_q.ports),
    .window_o(ports_d)
  );

  kt_rx_window #(
      .Bytes(KT_WIN_BYTES)
  ) u_pay_window (
    .beat_i  (l4_q.beat.data),
    .idx_i   (l4_q.beat.idx),
    .quad_i  (l4_q.l4.pay_quad),
    .window_i(rec_q.payload),
    .window_o(payload_d)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_done_q <= 1'b1;
      push_q     <= 1'b0;
      fault_q    <= 1'b0;
    end else begin
      push_q <= rec_active && closes;
      if (rec_active) begin
        rec_done_q <= closes;
        fault_q    <= fault_any;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_active) begin
      rec_q.info      <= l4_q.info;
      rec_q.ipv4      <= l4_q.ipv4;
      rec_q.ipv6      <= l4_q.ipv6;
      rec_q.l4        <= l4_q.l4.l4_ok;
      rec_q.ip_good   <= (l4_q.ipv4 || l4_q.ipv6) && !l4_q.hdr_err && ip_whole;
      rec_q.l4_good   <= l4_q.l4.l4_ok && !truncated;
      rec_q.parse_err <= parse_err;
      rec_q.proto     <= l4_q.proto;
      rec_q.len       <= l4_q.len;
      rec_q.len_sat   <= l4_q.len_sat;
      rec_q.pay_bytes <= pay_bytes;
      rec_q.addr      <= addr_d;
      rec_q.ports     <= ports_d;
      rec_q.payload   <= payload_d;
    end
  end

  // ---------------------------------------------------------------------------
  // KEY, HASH AND PUSH
  // ---------------------------------------------------------------------------
  logic                       rec_ip;
  logic                       keyed;
  logic                       no_l4;
  logic [KT_PROTO_W-1:0]      proto_out;
  logic [ PortBytes-1:0][7:0] ports_out;
  logic [AddrBytes-1:0][7:0] src_addr, dst_addr;
  logic     [KeyBytes-1:0][7:0] key;
  logic     [    SetW-1:0]      key_set;
  logic     [KT_TAG_W-1:0]      key_tag;
  logic     [KT_WIN_W-1:0]      payload_out;
  kt_meta_t                     meta_rec;

  assign rec_ip    = rec_q.ipv4 || rec_q.ipv6;
  assign keyed     = rec_ip && (rec_q.ipv6 == rec_q.info.key_v6) && !rec_q.parse_err;
  assign no_l4     = keyed && !rec_q.l4;

  // Protocol and ports are reported whenever their header passed its checks
  // and arrived whole, whatever the class
  assign proto_out = rec_q.ip_good ? rec_q.proto : '0;
  assign ports_out = rec_q.l4_good ? rec_q.ports : '0;

  // IPv4 addresses sit in the last four bytes of each 16-byte key field
  always_comb begin
    if (rec_q.ipv6) begin
      src_addr = rec_q.addr[AddrBytes-1:0];
      dst_addr = rec_q.addr[2*AddrBytes-1:AddrBytes];
    end else begin
      src_addr = '0;
      dst_addr = '0;
      for (int unsigned i = 0; i < 4; i++) begin
        src_addr[AddrBytes-4+i] = rec_q.addr[i];
        dst_addr[AddrBytes-4+i] = rec_q.addr[4+i];
      end
    end
  end

  always_comb begin
    key[0] = 8'(rec_q.info.port);
    key[1] = proto_out;
    for (int i = 0; i < AddrBytes; i++) begin
      key[2+i]           = src_addr[i];
      key[2+AddrBytes+i] = dst_addr[i];
    end
    for (int i = 0; i < PortBytes; i++) begin
      key[2+2*AddrBytes+i] = ports_out[i];
    end
  end

  kt_rx_crc #(
      .KeyBytes(KeyBytes),
      .SetW    (SetW)
  ) u_crc (
    .key_i(key),
    .set_o(key_set),
    .tag_o(key_tag)
  );

  always_comb begin
    for (int i = 0; i < KT_WIN_BYTES; i++) begin
      payload_out[KT_WIN_W-1-8*i-:8] = 8'h00;
      if (KT_WIN_CNT_W'(i) < rec_q.pay_bytes) begin
        payload_out[KT_WIN_W-1-8*i-:8] = rec_q.payload[i];
      end
    end
  end

  always_comb begin
    meta_rec            = '0;
    meta_rec.seq        = rec_q.info.seq;
    meta_rec.port       = rec_q.info.port;
    meta_rec.keyed      = keyed;
    meta_rec.no_l4      = no_l4;
    meta_rec.parse_err  = rec_q.parse_err;
    meta_rec.set        = keyed ? key_set[KT_SET_W-1:0] : '0;
    meta_rec.tag        = keyed ? key_tag : '0;
    meta_rec.proto      = proto_out;
    meta_rec.sport      = {ports_out[0], ports_out[1]};
    meta_rec.dport      = {ports_out[2], ports_out[3]};
    meta_rec.len        = rec_q.len;
    meta_rec.arrival    = rec_q.info.arrival;
    meta_rec.payload    = payload_out;
    meta_rec.pay_bytes  = rec_q.pay_bytes;
    meta_rec.ent_m      = rec_q.info.ent_m;
    meta_rec.ent_n      = rec_q.info.ent_n;
    meta_rec.ent_thr    = rec_q.info.ent_thr;
    meta_rec.wexp       = rec_q.info.wexp;
    meta_rec.bank       = rec_q.info.bank;
    meta_rec.bank_valid = rec_q.info.bank_valid;
  end

  // ---------------------------------------------------------------------------
  // FULL KEY
  // ---------------------------------------------------------------------------
  // The full key takes the place of the record, so its push follows the key's
  // own close beat and the record stage above is left without a reader.
  logic key_late;

  if (FullKey) begin : g_full_key
    logic                         key_push;
    logic                         unused_record;
    logic                         walk_valid;
    kt_walk_beat_t                walk;
    kt_walk_head_t                walk_head;
    logic          [KT_SEQ_W-1:0] key_seq;

    kt_rx_ext_walk u_ext_walk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (eth_valid_q),
      .first_i    (eth_q.beat.first),
      .last_i     (eth_q.beat.last),
      .idx_i      (eth_q.beat.idx),
      .data_i     (eth_q.beat.data),
      .frame_len_i(eth_q.stat.frame_len),
      .l3_quad_i  (eth_q.eth.l3_quad),
      .valid_o    (walk_valid),
      .walk_o     (walk),
      .head_o     (walk_head)
    );

    kt_rx_key u_key (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .valid_i     (l4_valid_q),
      .first_i     (l4_q.beat.first),
      .last_i      (l4_q.beat.last),
      .idx_i       (l4_q.beat.idx),
      .data_i      (l4_q.beat.data),
      .frame_len_i (l4_q.stat.frame_len),
      .fault_i     (l4_q.stat.fault),
      .port_i      (l4_q.info.port),
      .seq_i       (l4_q.info.seq),
      .ipv4_i      (l4_q.ipv4),
      .ipv6_i      (l4_q.ipv6),
      .hdr_err_i   (l4_q.hdr_err),
      .proto_i     (l4_q.proto),
      .l4_quad_i   (l4_q.l4_quad),
      .addr_quad_i (l4_q.addr_quad),
      .walk_valid_i(walk_valid),
      .walk_i      (walk),
      .head_i      (walk_head),
      .push_o      (key_push),
      .key_o       (key_full_o),
      .kind_o      (key_kind_o),
      .seq_o       (key_seq),
      .late_keep_o (key_late)
    );

    always_comb begin
      meta_o      = '0;
      meta_o.seq  = key_seq;
      meta_o.port = key_full_o.port;
    end

    assign meta_push_o   = key_push;
    assign meta_set_o    = '0;
    assign unused_record = ^{meta_rec, key_set};
  end else begin : g_record
    assign key_late    = 1'b0;
    assign key_full_o  = '0;
    assign key_kind_o  = KT_FRAME_NON_IP;
    assign meta_o      = meta_rec;
    assign meta_push_o = push_q;
    assign meta_set_o  = keyed ? key_set : '0;
  end

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    evt_o           = '0;
    evt_o.rx_pkt    = first_accept;
    evt_o.rx_port   = first_accept ? info_new.port : '0;
    evt_o.rx_stall  = s_axis_tvalid_i && !s_axis_tready_o && enable_i;
    evt_o.not_keyed = push_q && !keyed;
    evt_o.no_l4     = push_q && no_l4;
    evt_o.parse_err = push_q && rec_q.parse_err;
    evt_o.late_keep = late_keep;
    evt_o.len_sat   = push_q && rec_q.len_sat;
    if (FullKey) begin
      evt_o.not_keyed = 1'b0;
      evt_o.no_l4     = 1'b0;
      evt_o.parse_err = 1'b0;
      evt_o.late_keep = key_late;
      evt_o.len_sat   = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [SliceW-1:0] in_beat;
  assign in_beat = {s_axis_tuser_i, s_axis_tlast_i, s_axis_tkeep_i, s_axis_tdata_i};

  `KT_ASSERT(in_hold, s_axis_tvalid_i && !s_axis_tready_o |=> s_axis_tvalid_i && $stable(in_beat))
  `KT_ASSERT(admit_rule, first_accept |-> enable_i && (admit_sum < AdmitW'(AdmitDepth)))
  `KT_ASSERT_ALWAYS(admit_bound, admit_sum <= AdmitW'(AdmitDepth))
  `KT_ASSERT(push_room, meta_push_o |-> (meta_level_i < MetaLevelW'(KT_META_DEPTH)))
  `KT_ASSERT(push_owned, meta_push_o |-> (building_q != '0))
  `KT_ASSERT(one_record, l4_valid_q && l4_q.beat.first |-> rec_done_q)
  `KT_ASSERT(meta_known, meta_push_o |-> !$isunknown(meta_o))
  `KT_ASSERT_KNOWN(ready_known, {s_axis_tready_o, meta_push_o, m_pkt_tvalid_o, busy_o})
  `KT_COVER(close_late, meta_push_o && rec_q.pay_bytes == KT_WIN_CNT_W'(KT_WIN_BYTES))
  `KT_COVER(admit_full, s_axis_tvalid_i && !mid_q && enable_i && !admit_ok)
  `KT_COVER(late_fault, late_keep)

`ifndef SYNTHESIS
  // The needed bytes end by frame byte 174, so beat 5 always closes
  localparam logic [BeatIdxW-1:0] CloseBeat = BeatIdxW'(5);

  `KT_ASSERT(close_bound, rec_active && (l4_q.beat.idx == CloseBeat) |-> closes)

  // Records leave in the order their first beats came in
  logic [KT_SEQ_W-1:0] push_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_seq_q <= '0;
    end else if (meta_push_o) begin
      push_seq_q <= push_seq_q + 1'b1;
    end
  end

  `KT_ASSERT(push_order, meta_push_o |-> (meta_o.seq == push_seq_q))
`endif

endmodule
