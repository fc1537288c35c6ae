// Full key and frame kind of each frame, pushed at the beat that decides them.
`include "kt_assert.svh"

module kt_rx_key
  import kt_pkg::*;
#(
  localparam int unsigned BeatIdxW = 3,
  localparam int unsigned QuadW = 6,
  localparam int unsigned FrameLenW = 9
) (
  input logic clk_i,
  input logic rst_ni,

  // Beat from the parser's L4 stage
  input logic                  valid_i,
  input logic                  first_i,
  input logic                  last_i,
  input logic [  BeatIdxW-1:0] idx_i,
  input logic [ KT_DATA_W-1:0] data_i,
  input logic [ FrameLenW-1:0] frame_len_i,
  input logic                  fault_i,      // TKEEP not allowed on this beat
  input logic [ KT_PORT_W-1:0] port_i,
  input logic [  KT_SEQ_W-1:0] seq_i,
  input logic                  ipv4_i,
  input logic                  ipv6_i,
  input logic                  hdr_err_i,    // version or IHL check failed
  input logic [KT_PROTO_W-1:0] proto_i,      // IPv4 protocol or IPv6 next header
  input logic [     QuadW-1:0] l4_quad_i,    // IPv4 ports at 4*quad + 2
  input logic [     QuadW-1:0] addr_quad_i,

  // The same beat from the walk
  input logic          walk_valid_i,
  input kt_walk_beat_t walk_i,
  input kt_walk_head_t head_i,

  // Record
  output logic                          push_o,
  output kt_full_key_t                  key_o,
  output kt_frame_kind_e                kind_o,
  output logic           [KT_SEQ_W-1:0] seq_o,
  output logic                          late_keep_o
);

  localparam int unsigned PosW = KT_WALK_POS_W;
  localparam int unsigned AddrBytes = KT_ADDR_W / 8;
  localparam int unsigned Ipv4AddrBytes = 4;
  localparam int unsigned PortBytes = 4;
  localparam logic [PosW-1:0] FirstPos = PosW'(8);
  localparam logic [PosW-1:0] EndPos = PosW'(15);
  localparam logic [7:0] NextHopOpts = 8'd0;
  localparam logic [7:0] NextRouting = 8'd43;
  localparam logic [7:0] NextFragment = 8'd44;
  localparam logic [7:0] NextDestOpts = 8'd60;
  localparam logic [7:0] ProtoTcp = 8'd6;
  localparam logic [7:0] ProtoUdp = 8'd17;

  typedef enum logic [1:0] {
    PEND_NONE   = 2'd0,
    PEND_OFFSET = 2'd1,  // fragment offset in the next beat
    PEND_DPORT  = 2'd2   // destination port in the next beat
  } pend_e;

  typedef struct packed {
    logic                   done;       // L4 state decided
    kt_l4_state_e           l4_state;
    logic [KT_PROTO_W-1:0]  proto;      // last next header read
    logic [KT_L4PORT_W-1:0] sport;
    logic [KT_L4PORT_W-1:0] dport;
    logic [PosW-1:0]        pos;        // next header to read
    kt_walk_cls_e           cls;
    pend_e                  pend;
    logic [KT_PROTO_W-1:0]  pend_next;  // next header of a fragment header waiting for its offset
  } walk_t;

  function automatic walk_t decide(walk_t walk, kt_l4_state_e l4_state);
    walk_t result;
    result          = walk;
    result.done     = 1'b1;
    result.pend     = PEND_NONE;
    result.l4_state = l4_state;
    return result;
  endfunction

  // Whether a walk at this position enters the beat's table, and its step there
  function automatic logic enters(logic [PosW-1:0] base, logic [PosW-1:0] pos);
    logic [PosW-1:0] slot;
    slot = pos - base;
    return (pos >= base) && (slot < PosW'(KT_WALK_SLOTS));
  endfunction

  function automatic kt_walk_step_t lookup(
      kt_walk_step_t [KT_WALK_SLOTS-1:0][KT_WALK_CLASSES-1:0] table_in, logic [PosW-1:0] base,
      logic [PosW-1:0] pos, kt_walk_cls_e cls);
    logic          [                1:0] slot;
    kt_walk_step_t [KT_WALK_CLASSES-1:0] row;
    slot = 2'(pos - base);
    row  = table_in[slot];
    case (cls)
      WALK_FRAG:  return row[WALK_FRAG];
      WALK_PORTS: return row[WALK_PORTS];
      default:    return row[WALK_OPTS];
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // WALK STATE
  // ---------------------------------------------------------------------------
  logic                                  rec_done_q;
  logic                                  push_q;
  walk_t                                 walk_q;
  logic                                  fault_q;
  kt_frame_kind_e                        kind_q;
  logic                                  ipv6_q;
  logic           [  KT_PORT_W-1:0]      port_q;
  logic           [   KT_SEQ_W-1:0]      seq_q;
  logic           [2*AddrBytes-1:0][7:0] addr_q;
  logic           [  PortBytes-1:0][7:0] ports_q;

  logic                                  active;
  walk_t                                 walk_init;
  walk_t                                 walk_in;
  walk_t                                 walk_d;
  logic           [2*AddrBytes-1:0][7:0] addr_d;
  logic           [  PortBytes-1:0][7:0] ports_d;
  logic           [  FrameLenW-1:0]      port_end;
  logic           [  FrameLenW-1:0]      addr_bytes;
  logic           [  FrameLenW-1:0]      addr_end;
  logic                                  ip_frame;
  logic                                  fault_any;
  logic                                  closes;
  kt_frame_kind_e                        kind_d;
  logic                                  first_enters;
  logic                                  later_enters;
  logic                                  ports_here;
  kt_walk_step_t                         first_step;
  kt_walk_step_t                         later_step;

  assign active = valid_i && (first_i || !rec_done_q);
  assign port_end = FrameLenW'({l4_quad_i, 2'b10}) + FrameLenW'(PortBytes);
  assign addr_bytes = ipv6_i ? FrameLenW'(2 * AddrBytes) : FrameLenW'(2 * Ipv4AddrBytes);
  assign addr_end = FrameLenW'({addr_quad_i, 2'b10}) + addr_bytes;
  assign ports_here = (idx_i == BeatIdxW'((port_end - 1'b1) >> 5))
      && (!last_i || frame_len_i >= port_end);
  assign ip_frame = (ipv4_i || ipv6_i) && !hdr_err_i && !head_i.three_tags && !head_i.eth_short;

  // The first beat starts the walk at the IP header's own next header
  always_comb begin
    walk_init       = '0;
    walk_init.proto = proto_i;
    walk_init.pos   = FirstPos;
    case (proto_i)
      NextHopOpts, NextRouting, NextDestOpts: walk_init.cls = WALK_OPTS;
      NextFragment: walk_init.cls = WALK_FRAG;
      ProtoTcp, ProtoUdp: walk_init.cls = WALK_PORTS;
      default: walk_init.cls = WALK_END;
    endcase
    if (!ip_frame) begin
      walk_init.done = 1'b1;
    end else if (ipv4_i && (!head_i.v4_first || walk_init.cls != WALK_PORTS)) begin
      walk_init.done     = 1'b1;
      walk_init.l4_state = KT_L4_ABSENT;
    end else if (ipv6_i && walk_init.cls == WALK_END) begin
      walk_init.done     = 1'b1;
      walk_init.l4_state = KT_L4_ABSENT;
    end
  end

  assign walk_in = first_i ? walk_init : walk_q;

  // TABLE LOOKUP
  // Both lookups run from registers and the first beat only picks one, to keep
  // the wide fanout of first_i out of the slot subtract.
  assign first_enters = enters(walk_i.base, FirstPos);
  assign first_step = lookup(walk_i.step, walk_i.base, FirstPos, walk_init.cls);
  assign later_enters = enters(walk_i.base, walk_q.pos);
  assign later_step = lookup(walk_i.step, walk_i.base, walk_q.pos, walk_q.cls);

  always_comb begin
    walk_t         walk;
    kt_walk_step_t step;
    logic          in_table;
    walk = walk_in;

    // IPv4 ports
    // An IPv4 frame never leaves the walk pending, so the IPv6 steps are kept
    // off its path.
    if (ipv4_i) begin
      if (!walk.done && ports_here) begin
        walk.sport = {ports_d[0], ports_d[1]};
        walk.dport = {ports_d[2], ports_d[3]};
        walk = decide(walk, KT_L4_PRESENT);
      end
    end else begin
      // Bytes left over from the previous beat
      if (!walk.done && walk.pend == PEND_OFFSET) begin
        if (!walk_i.carry_have) begin
          walk = decide(walk, KT_L4_UNKNOWN);
        end else begin
          walk.proto = walk.pend_next;
          walk.pend  = PEND_NONE;
          if ((walk_i.carry[0] != '0) || (walk_i.carry[1][7:3] != '0)) begin
            walk = decide(walk, KT_L4_ABSENT);
          end else if (walk.cls == WALK_END) begin
            walk = decide(walk, KT_L4_ABSENT);
          end
        end
      end
      if (!walk.done && walk.pend == PEND_DPORT) begin
        if (walk_i.carry_have) begin
          walk.dport = {walk_i.carry[0], walk_i.carry[1]};
          walk = decide(walk, KT_L4_PRESENT);
        end else begin
          walk = decide(walk, KT_L4_UNKNOWN);
        end
      end

      // IPv6 headers that start in this beat
      step     = first_i ? first_step : later_step;
      in_table = first_i ? first_enters : later_enters;
      if (ipv6_i && !walk.done && walk.pend == PEND_NONE && in_table) begin
        if (step.read) begin
          walk.proto = walk_i.slot_bytes[step.read_slot][0];
        end
        case (step.exit)
          EXIT_LATER: begin
            walk.pos = step.next_pos;
            walk.cls = step.next_cls;
          end
          EXIT_OFFSET: begin
            walk.pend      = PEND_OFFSET;
            walk.pend_next = walk_i.slot_bytes[KT_WALK_SLOTS-1][0];
            walk.pos       = step.next_pos;
            walk.cls       = step.next_cls;
          end
          EXIT_DPORT: begin
            walk.pend = PEND_DPORT;
            walk.sport = {
              walk_i.slot_bytes[KT_WALK_SLOTS-1][0], walk_i.slot_bytes[KT_WALK_SLOTS-1][1]
            };
          end
          default: begin
            walk.sport = {
              walk_i.slot_bytes[step.port_slot][0], walk_i.slot_bytes[step.port_slot][1]
            };
            walk.dport = {
              walk_i.slot_bytes[step.port_slot][2], walk_i.slot_bytes[step.port_slot][3]
            };
            walk = decide(walk, step.l4_state);
          end
        endcase
      end
    end

    // A frame that ends first leaves the walk unknown
    if (last_i && !walk.done) begin
      walk = decide(walk, KT_L4_UNKNOWN);
    end
    walk_d = walk;
  end

  // ---------------------------------------------------------------------------
  // ADDRESSES AND IPV4 PORTS
  // ---------------------------------------------------------------------------
  kt_rx_window #(
      .Bytes(2 * AddrBytes)
  ) u_addr_window (
    .beat_i  (data_i),
    .idx_i   (idx_i),
    .quad_i  (addr_quad_i),
    .window_i(addr_q),
    .window_o(addr_d)
  );

  kt_rx_window #(
      .Bytes(PortBytes)
  ) u_port_window (
    .beat_i  (data_i),
    .idx_i   (idx_i),
    .quad_i  (l4_quad_i),
    .window_i(ports_q),
    .window_o(ports_d)
  );

  // ---------------------------------------------------------------------------
  // KIND AND CLOSE
  // ---------------------------------------------------------------------------
  // IP addresses end in beat 1 whatever the tags, so an IP frame never closes
  // before it
  assign fault_any = (!first_i && fault_q) || fault_i;
  assign closes    = last_i || !ip_frame || (walk_d.done && idx_i != '0);

  always_comb begin
    if (fault_any || head_i.three_tags || head_i.eth_short) begin
      kind_d = KT_FRAME_UNPARSED;
    end else if (!ipv4_i && !ipv6_i) begin
      kind_d = KT_FRAME_NON_IP;
    end else if (hdr_err_i || (last_i && frame_len_i < addr_end)) begin
      kind_d = KT_FRAME_UNPARSED;
    end else begin
      kind_d = KT_FRAME_IP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_done_q <= 1'b1;
      push_q     <= 1'b0;
      fault_q    <= 1'b0;
    end else begin
      push_q <= active && closes;
      if (active) begin
        rec_done_q <= closes;
        fault_q    <= fault_any;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (active) begin
      walk_q  <= walk_d;
      kind_q  <= kind_d;
      ipv6_q  <= ipv6_i;
      port_q  <= port_i;
      seq_q   <= seq_i;
      addr_q  <= addr_d;
      ports_q <= ports_d;
    end
  end

  // ---------------------------------------------------------------------------
  // KEY
  // ---------------------------------------------------------------------------
  always_comb begin
    key_o      = '0;
    key_o.port = port_q;
    if (kind_q == KT_FRAME_IP) begin
      key_o.l4_state = walk_q.l4_state;
      key_o.ipv6     = ipv6_q;
      key_o.proto    = walk_q.proto;
      if (walk_q.l4_state == KT_L4_PRESENT) begin
        key_o.sport = walk_q.sport;
        key_o.dport = walk_q.dport;
      end
      for (int unsigned i = 0; i < AddrBytes; i++) begin
        if (ipv6_q) begin
          key_o.saddr[KT_ADDR_W-1-8*i-:8] = addr_q[i];
          key_o.daddr[KT_ADDR_W-1-8*i-:8] = addr_q[AddrBytes+i];
        end else if (i < Ipv4AddrBytes) begin
          key_o.saddr[8*Ipv4AddrBytes-1-8*i-:8] = addr_q[i];
          key_o.daddr[8*Ipv4AddrBytes-1-8*i-:8] = addr_q[Ipv4AddrBytes+i];
        end
      end
    end
  end

  assign push_o      = push_q;
  assign kind_o      = kind_q;
  assign seq_o       = seq_q;
  assign late_keep_o = valid_i && !first_i && rec_done_q && fault_i;

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The ports after 56 bytes of extension headers and two tags end at byte 121
  localparam logic [BeatIdxW-1:0] CloseBeat = BeatIdxW'(3);

  `KT_ASSERT(walk_aligned, valid_i == walk_valid_i)
  `KT_ASSERT(close_bound, active && (idx_i == CloseBeat) |-> closes)
  `KT_ASSERT(one_record, valid_i && first_i |-> rec_done_q)
  `KT_ASSERT(ports_present,
             push_q && kind_q == KT_FRAME_IP |-> walk_q.done && walk_q.pend == PEND_NONE)
  `KT_ASSERT(v4_never_pending, active && ipv4_i |-> walk_in.pend == PEND_NONE)
  `KT_ASSERT(pos_range, active && !walk_d.done |-> walk_d.pos >= FirstPos && walk_d.pos <= EndPos)

  // A fragment header at the edge of a beat sits at slot 8, 9, 12 or 13, so
  // the header after it never starts past the 56 bytes and the offset alone
  // decides
  `KT_ASSERT(offset_inside, active && walk_d.pend == PEND_OFFSET |-> walk_d.pos < EndPos)
  `KT_ASSERT_KNOWN(push_known, push_q)
  `KT_ASSERT(key_known, push_q |-> !$isunknown({key_o, kind_o, seq_o}))
  `KT_COVER(kind_non_ip, push_q && kind_q == KT_FRAME_NON_IP)
  `KT_COVER(kind_unparsed, push_q && kind_q == KT_FRAME_UNPARSED)
  `KT_COVER(l4_present_v6,
            push_q && kind_q == KT_FRAME_IP && ipv6_q && walk_q.l4_state == KT_L4_PRESENT)
  `KT_COVER(l4_absent_v6,
            push_q && kind_q == KT_FRAME_IP && ipv6_q && walk_q.l4_state == KT_L4_ABSENT)
  `KT_COVER(l4_unknown_v6,
            push_q && kind_q == KT_FRAME_IP && ipv6_q && walk_q.l4_state == KT_L4_UNKNOWN)
  `KT_COVER(l4_unknown_v4,
            push_q && kind_q == KT_FRAME_IP && !ipv6_q && walk_q.l4_state == KT_L4_UNKNOWN)
  `KT_COVER(offset_next_beat, active && walk_in.pend == PEND_OFFSET)
  `KT_COVER(dport_next_beat, active && walk_in.pend == PEND_DPORT)
  `KT_COVER(close_beat_3, push_q && kind_q == KT_FRAME_IP && $past(idx_i) == CloseBeat)

endmodule
