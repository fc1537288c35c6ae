// IPv6 extension-header walk of one beat, worked out for every slot the walk can enter it at.
`include "kt_assert.svh"

module kt_rx_ext_walk
  import kt_pkg::*;
#(
  localparam int unsigned BeatIdxW = 3,
  localparam int unsigned QuadW = 6,
  localparam int unsigned FrameLenW = 9
) (
  input logic clk_i,
  input logic rst_ni,

  // Beat from the parser's Ethernet stage
  input logic                 valid_i,
  input logic                 first_i,
  input logic                 last_i,
  input logic [ BeatIdxW-1:0] idx_i,
  input logic [KT_DATA_W-1:0] data_i,
  input logic [FrameLenW-1:0] frame_len_i,
  input logic [    QuadW-1:0] l3_quad_i,

  // The same beat two cycles later
  output logic          valid_o,
  output kt_walk_beat_t walk_o,
  output kt_walk_head_t head_o
);

  localparam int unsigned PosW = KT_WALK_POS_W;
  localparam int unsigned Slots = KT_WALK_SLOTS;
  localparam int unsigned LaneCntW = 6;
  localparam logic [PosW-1:0] EndPos = PosW'(15);  // header after the 56 bytes
  localparam logic [PosW-1:0] FarPos = PosW'(28);  // base of every beat past beat 3
  localparam logic [QuadW-1:0] NoTagQuad = QuadW'(3);  // IP header at byte 14
  localparam logic [QuadW-1:0] TwoTagQuad = QuadW'(5);  // IP header at byte 22
  localparam logic [15:0] TpidCtag = 16'h8100;
  localparam logic [15:0] TpidStag = 16'h88A8;
  localparam logic [7:0] NextHopOpts = 8'd0;
  localparam logic [7:0] NextRouting = 8'd43;
  localparam logic [7:0] NextFragment = 8'd44;
  localparam logic [7:0] NextDestOpts = 8'd60;
  localparam logic [7:0] NextTcp = 8'd6;
  localparam logic [7:0] NextUdp = 8'd17;

  typedef struct packed {
    logic [3:0][7:0] bytes;
    logic            head_have;  // next header and length in the frame
    logic            full_have;  // all four bytes in this beat and the frame
    logic [PosW-1:0] pos;
    kt_walk_cls_e    cls;        // class of the header this one names
    logic [PosW-1:0] next_opts;  // position after it as an options header, saturated
    logic            offset_nz;  // fragment offset not 0
  } slot_t;

  typedef struct packed {
    logic              last;
    logic              straddle;    // slot 3 runs into the next beat
    logic [PosW-1:0]   base;
    logic [1:0][7:0]   carry;
    logic              carry_have;
    slot_t [Slots-1:0] slot;
  } slots_stage_t;

  function automatic logic [7:0] lane(logic [KT_DATA_W-1:0] data, int unsigned index);
    return data[8*index+:8];
  endfunction

  // ---------------------------------------------------------------------------
  // SLOT STAGE
  // ---------------------------------------------------------------------------
  // Extension headers start 40 bytes after the IP header, at byte 54, 58 or
  // 62, so every slot starts at lane 2 or 6 modulo 8 and a beat holds four.
  logic slots_valid_q;
  slots_stage_t slots_d, slots_q;
  kt_walk_head_t head_new, head_d, head_q;
  logic                odd_quad;
  logic [LaneCntW-1:0] lanes_in;
  logic [         7:0] l3_pos;

  assign odd_quad = l3_quad_i[0];
  assign lanes_in = last_i ? LaneCntW'(frame_len_i - FrameLenW'({idx_i, 5'b0})) : LaneCntW'(32);
  assign l3_pos   = {l3_quad_i, 2'b10};

  always_comb begin
    slot_t       slot;
    int unsigned offset;
    slots_d          = '0;
    slots_d.last     = last_i;
    slots_d.straddle = odd_quad;
    slots_d.base     = FarPos;
    if (idx_i < BeatIdxW'(4)) begin
      slots_d.base = PosW'({idx_i, 2'b00}) + ((l3_quad_i == NoTagQuad) ? PosW'(2) : PosW'(1));
    end
    slots_d.carry      = {lane(data_i, 1), lane(data_i, 0)};
    slots_d.carry_have = (lanes_in >= LaneCntW'(2));

    for (int unsigned k = 0; k < Slots; k++) begin
      slot   = '0;
      offset = (odd_quad ? 6 : 2) + 8 * k;
      for (int unsigned b = 0; b < 4; b++) begin
        if (!odd_quad) begin
          slot.bytes[b] = lane(data_i, 2 + 8 * k + b);
        end else if (6 + 8 * k + b < KT_DATA_W / 8) begin
          slot.bytes[b] = lane(data_i, 6 + 8 * k + b);
        end
      end
      slot.head_have = (lanes_in >= LaneCntW'(offset + 2));
      slot.full_have = (offset + 4 <= KT_DATA_W / 8) && (lanes_in >= LaneCntW'(offset + 4));
      slot.pos       = slots_d.base + PosW'(k);
      case (slot.bytes[0])
        NextHopOpts, NextRouting, NextDestOpts: slot.cls = WALK_OPTS;
        NextFragment: slot.cls = WALK_FRAG;
        NextTcp, NextUdp: slot.cls = WALK_PORTS;
        default: slot.cls = WALK_END;
      endcase
      slot.offset_nz = (slot.bytes[2] != '0) || (slot.bytes[3][7:3] != '0);

      // Positions past the 56 bytes only need to read as past
      if ((slot.bytes[1] > 8'(EndPos)) || (slot.pos > EndPos)) begin
        slot.next_opts = '1;
      end else begin
        slot.next_opts = slot.pos + PosW'(slot.bytes[1]) + PosW'(1);
      end
      slots_d.slot[k] = slot;
    end
  end

  // Frame fields of the first beat, kept for the later ones
  always_comb begin
    logic [15:0] type_third;
    logic [15:0] flags_offset;  // IPv4 bytes 6 and 7, flags above the offset
    type_third = {lane(data_i, 20), lane(data_i, 21)};
    case (l3_quad_i)
      QuadW'(4): flags_offset = {lane(data_i, 24), lane(data_i, 25)};
      QuadW'(5): flags_offset = {lane(data_i, 28), lane(data_i, 29)};
      default:   flags_offset = {lane(data_i, 20), lane(data_i, 21)};
    endcase
    head_new.three_tags = (l3_quad_i == TwoTagQuad)
        && ((type_third == TpidCtag) || (type_third == TpidStag));
    head_new.eth_short = last_i && (frame_len_i < FrameLenW'(l3_pos));
    head_new.v4_first = ((flags_offset & 16'h1FFF) == '0);
    head_d = first_i ? head_new : head_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_valid_q <= 1'b0;
      valid_o       <= 1'b0;
    end else begin
      slots_valid_q <= valid_i;
      valid_o       <= slots_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      slots_q <= slots_d;
      head_q  <= head_d;
    end
  end

  // ---------------------------------------------------------------------------
  // WALK STAGE
  // ---------------------------------------------------------------------------
  // Each entry is worked out from the last slot back, so a header that ends
  // inside the beat takes the outcome already found for the slot it leads to.
  kt_walk_beat_t walk_d;

  always_comb begin
    slot_t            slot;
    logic             at_edge;  // slot 3 with its last two bytes in the next beat
    logic             frag;
    logic             read_ok;
    logic  [PosW-1:0] next;
    kt_walk_step_t ports, on, later;
    kt_walk_step_t [KT_WALK_CLASSES-1:0] row;  // outcomes of the slot a header leads to

    walk_d            = '0;
    walk_d.base       = slots_q.base;
    walk_d.carry      = slots_q.carry;
    walk_d.carry_have = slots_q.carry_have;
    for (int k = Slots - 1; k >= 0; k--) begin
      slot                 = slots_q.slot[k];
      at_edge              = slots_q.straddle && (k == Slots - 1);
      walk_d.slot_bytes[k] = slot.bytes;

      // TCP or UDP header at this slot
      ports                = '0;
      ports.port_slot      = 2'(k);
      ports.l4_state       = KT_L4_UNKNOWN;
      ports.exit           = EXIT_DONE;
      if (at_edge) begin
        if (slot.head_have && !slots_q.last) begin
          ports.exit = EXIT_DPORT;
        end
      end else if (slot.full_have) begin
        ports.l4_state = KT_L4_PRESENT;
      end
      walk_d.step[k][WALK_PORTS] = ports;

      // Options or fragment header at this slot
      for (int c = 0; c < 2; c++) begin
        frag    = (kt_walk_cls_e'(c) == WALK_FRAG);
        next    = frag ? slot.pos + PosW'(1) : slot.next_opts;
        read_ok = frag ? slot.full_have : slot.head_have;
        row     = walk_d.step[2'(next-slots_q.base)];
        case (slot.cls)
          WALK_FRAG:  later = row[WALK_FRAG];
          WALK_PORTS: later = row[WALK_PORTS];
          default:    later = row[WALK_OPTS];
        endcase
        on           = '0;
        on.exit      = EXIT_DONE;
        on.l4_state  = KT_L4_UNKNOWN;
        on.read_slot = 2'(k);
        on.next_cls  = slot.cls;
        on.next_pos  = next;
        if (frag && at_edge) begin
          // The offset comes with the next beat, and the header counts as read then
          if (slot.head_have && !slots_q.last) begin
            on.exit = EXIT_OFFSET;
          end
        end else if (read_ok) begin
          on.read = 1'b1;
          if (frag && slot.offset_nz) begin
            on.l4_state = KT_L4_ABSENT;
          end else if (next > EndPos) begin
            on.l4_state = KT_L4_UNKNOWN;
          end else if (slot.cls == WALK_END) begin
            on.l4_state = KT_L4_ABSENT;
          end else if (slot.cls != WALK_PORTS && next == EndPos) begin
            on.l4_state = KT_L4_UNKNOWN;
          end else if (next - slots_q.base < PosW'(Slots)) begin
            on = later;
            if (!later.read) begin
              on.read      = 1'b1;
              on.read_slot = 2'(k);
            end
          end else begin
            on.exit = EXIT_LATER;
          end
        end
        walk_d.step[k][c] = on;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slots_valid_q) begin
      walk_o <= walk_d;
      head_o <= head_q;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(first_known, valid_i |-> !$isunknown({first_i, last_i, idx_i, l3_quad_i}))
  `KT_ASSERT(quad_range, valid_i |-> (l3_quad_i >= NoTagQuad) && (l3_quad_i <= TwoTagQuad))
  `KT_ASSERT(next_forward, slots_valid_q |-> (slots_q.slot[0].next_opts > slots_q.slot[0].pos))

endmodule
