// Shared widths, records and encodings of Kithairon-MAP.
package kt_pkg;

  // ---------------------------------------------------------------------------
  // STREAMS
  // ---------------------------------------------------------------------------
  localparam int unsigned KT_DATA_W = 256;
  localparam int unsigned KT_KEEP_W = KT_DATA_W / 8;
  localparam int unsigned KT_USER_W = 2;
  localparam int unsigned KT_TIME_NS_W = 64;
  localparam int unsigned KT_VRD_W = 64;
  localparam int unsigned KT_EXP_W = 256;

  // APB
  localparam int unsigned KT_APB_ADDR_W = 12;
  localparam int unsigned KT_APB_DATA_W = 32;

  // ---------------------------------------------------------------------------
  // FLOW TABLE GEOMETRY
  // ---------------------------------------------------------------------------
  localparam int unsigned KT_SETS = 2048;
  localparam int unsigned KT_SET_W = $clog2(KT_SETS);
  localparam int unsigned KT_WAYS = 4;
  localparam int unsigned KT_WAY_W = $clog2(KT_WAYS);
  localparam int unsigned KT_FLOW_W = KT_SET_W + KT_WAY_W;  // flow index {set, way}
  localparam int unsigned KT_PAIRS = KT_SETS * KT_WAYS;
  localparam int unsigned KT_OCC_W = $clog2(KT_PAIRS + 1);

  // ---------------------------------------------------------------------------
  // FIELD WIDTHS
  // ---------------------------------------------------------------------------
  localparam int unsigned KT_TAG_W = 24;
  localparam int unsigned KT_CNT_W = 16;
  localparam int unsigned KT_TIME_W = 32;  // arrival time in time units
  localparam int unsigned KT_SAMPLE_W = 16;
  localparam int unsigned KT_SEQ_W = 16;
  localparam int unsigned KT_PORT_W = 2;
  localparam int unsigned KT_PROTO_W = 8;
  localparam int unsigned KT_L4PORT_W = 16;
  localparam int unsigned KT_ADDR_W = 128;  // IPv4 zero-extended
  localparam int unsigned KT_TSCALE_W = 5;
  localparam int unsigned KT_TSCALE_MAX = 20;

  // Means are u16.17, variances a 6-bit exponent over a 20-bit mantissa
  localparam int unsigned KT_MEAN_INT_W = 16;
  localparam int unsigned KT_MEAN_FRAC_W = 17;
  localparam int unsigned KT_MEAN_W = KT_MEAN_INT_W + KT_MEAN_FRAC_W;
  localparam int unsigned KT_VAR_EXP_W = 6;
  localparam int unsigned KT_VAR_MAN_W = 20;
  localparam int unsigned KT_VAR_W = KT_VAR_EXP_W + KT_VAR_MAN_W;

  // Payload window
  localparam int unsigned KT_WIN_BYTES = 32;
  localparam int unsigned KT_WIN_W = KT_WIN_BYTES * 8;
  localparam int unsigned KT_WIN_CNT_W = $clog2(KT_WIN_BYTES + 1);

  // Per-packet configuration fields
  localparam int unsigned KT_ENT_N_W = 4;  // derivative count n, 4 to 8
  localparam int unsigned KT_WEXP_W = 4;  // switch exponent k, 8 to 12
  localparam int unsigned KT_ENT_N_MIN = 4;
  localparam int unsigned KT_ENT_N_MAX = 8;
  localparam int unsigned KT_WEXP_MIN = 8;
  localparam int unsigned KT_WEXP_MAX = 12;

  // Tree
  localparam int unsigned KT_TREE_LEVELS = 8;
  localparam int unsigned KT_TREE_NODES = (1 << KT_TREE_LEVELS) - 1;
  localparam int unsigned KT_NODE_IDX_W = 8;  // heap index 0 to 254
  localparam int unsigned KT_CLASS_W = 4;
  localparam int unsigned KT_ACTION_W = 2;
  localparam int unsigned KT_FSEL_W = 4;
  localparam int unsigned KT_THR_W = 16;
  localparam int unsigned KT_FEATURES = 16;  // selectable, 13 to 15 read zero

  // ---------------------------------------------------------------------------
  // PIPELINE TIMING
  // ---------------------------------------------------------------------------
  // An op issues at c0 (slot phase 0) and reads its set in the same cycle.
  // The ALU sees it at c3 and delivers at c15, writeback happens at c16
  // (phase 1). Older ops up to KT_FWD_MAX slots ahead are in flight.
  localparam int unsigned KT_SLOT = 3;
  localparam int unsigned KT_ALU_START = 3;
  localparam int unsigned KT_ALU_LAT = 12;
  localparam int unsigned KT_WB_CYCLE = KT_ALU_START + KT_ALU_LAT + 1;
  localparam int unsigned KT_FWD_MAX = (KT_WB_CYCLE - 1) / KT_SLOT;
  localparam int unsigned KT_FWD_W = $clog2(KT_FWD_MAX + 1);
  localparam int unsigned KT_ENT_LAT = 12;  // kt_entropy, from issue
  localparam int unsigned KT_FORCE_SCAN = 63;  // packet slots before a forced scanner slot

  // Queues
  localparam int unsigned KT_META_DEPTH = 8;
  localparam int unsigned KT_ADMIT_D = 4;
  localparam int unsigned KT_VRD_DEPTH = 16;
  localparam int unsigned KT_EXP_DEPTH = 8;

  // ---------------------------------------------------------------------------
  // ENCODINGS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ENT_M_64  = 2'd0,
    ENT_M_128 = 2'd1,
    ENT_M_256 = 2'd2
  } kt_ent_m_e;

  typedef enum logic [1:0] {
    EXP_NONE    = 2'd0,
    EXP_EVICTED = 2'd1,
    EXP_AGED    = 2'd2,
    EXP_FLUSHED = 2'd3
  } kt_exp_reason_e;

  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_PKT   = 2'd1,
    OP_AGE   = 2'd2,
    OP_FLUSH = 2'd3
  } kt_op_kind_e;

  // What the ALU does with an op
  typedef enum logic [1:0] {
    ALU_PASS   = 2'd0,  // forward the prior state unchanged
    ALU_INIT   = 2'd1,  // first packet of a new flow
    ALU_UPDATE = 2'd2   // packet of an existing flow
  } kt_alu_kind_e;

  // Tree feature selects
  typedef enum logic [KT_FSEL_W-1:0] {
    FEAT_LEN      = 4'd0,
    FEAT_IAT      = 4'd1,
    FEAT_COUNT    = 4'd2,
    FEAT_LEN_MEAN = 4'd3,
    FEAT_LEN_VAR  = 4'd4,
    FEAT_IAT_MEAN = 4'd5,
    FEAT_IAT_VAR  = 4'd6,
    FEAT_ENTROPY  = 4'd7,
    FEAT_SPORT    = 4'd8,
    FEAT_DPORT    = 4'd9,
    FEAT_PROTO    = 4'd10,
    FEAT_PORT     = 4'd11,
    FEAT_FLAGS    = 4'd12
  } kt_feat_sel_e;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  // Sampled per packet at first-beat acceptance
  typedef struct packed {
    logic                   port_mode;   // 1: 4x25G, port in key
    logic                   key_v6;      // 1: IPv6 keys
    kt_ent_m_e              ent_m;
    logic [KT_ENT_N_W-1:0]  ent_n;
    logic [KT_SAMPLE_W-1:0] ent_thr;
    logic [KT_WEXP_W-1:0]   wexp;
    logic [KT_TSCALE_W-1:0] tscale;
    logic                   bank;        // active tree bank
    logic                   bank_valid;  // active bank holds a committed program
  } kt_cfg_t;

  // ---------------------------------------------------------------------------
  // METADATA RECORD (parser to update pipeline)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KT_SEQ_W-1:0]     seq;
    logic [KT_PORT_W-1:0]    port;        // ingress port, 0 in 1x100G mode
    logic                    keyed;
    logic                    no_l4;
    logic                    parse_err;
    logic [KT_SET_W-1:0]     set;         // CRC-32 of the key, low bits
    logic [KT_TAG_W-1:0]     tag;         // CRC-32C of the key, low bits
    logic [KT_PROTO_W-1:0]   proto;
    logic [KT_L4PORT_W-1:0]  sport;
    logic [KT_L4PORT_W-1:0]  dport;
    logic [KT_SAMPLE_W-1:0]  len;         // IP length, saturated
    logic [KT_TIME_W-1:0]    arrival;     // time units at first beat
    logic [KT_WIN_W-1:0]     payload;     // payload byte 0 in bits 255:248
    logic [KT_WIN_CNT_W-1:0] pay_bytes;   // valid payload bytes, 0 to 32
    kt_ent_m_e               ent_m;
    logic [KT_ENT_N_W-1:0]   ent_n;
    logic [KT_SAMPLE_W-1:0]  ent_thr;
    logic [KT_WEXP_W-1:0]    wexp;
    logic                    bank;
    logic                    bank_valid;
  } kt_meta_t;

  // ---------------------------------------------------------------------------
  // FULL KEY (parser instance of the ACL)
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KT_L4_PRESENT = 2'd0,
    KT_L4_ABSENT  = 2'd1,
    KT_L4_UNKNOWN = 2'd2
  } kt_l4_state_e;

  typedef enum logic [1:0] {
    KT_FRAME_IP       = 2'd0,  // keyed, looked up
    KT_FRAME_NON_IP   = 2'd1,
    KT_FRAME_UNPARSED = 2'd2
  } kt_frame_kind_e;

  localparam int unsigned KT_CHUNK_W = 16;
  localparam int unsigned KT_CHUNKS = 19;

  // Full key of 304 bits. Chunk c sits at bits
  // [KT_CHUNK_W*(KT_CHUNKS-1-c) +: KT_CHUNK_W], so chunk 0 is on top.
  typedef struct packed {
    logic [2:0]   reserved;  // zero
    kt_l4_state_e l4_state;
    logic         ipv6;      // 1 IPv6, 0 IPv4
    logic [1:0]   port;      // ingress port from TUSER
    logic [7:0]   proto;     // IPv4 protocol, or IPv6 final next header
    logic [15:0]  sport;     // zero unless l4_state is present
    logic [15:0]  dport;
    logic [127:0] saddr;     // IPv4 address in the low 32 bits, zeros above
    logic [127:0] daddr;
  } kt_full_key_t;

  // IPv6 extension-header walk, one beat at a time. Positions count 8-byte
  // slots from 8 slots before the first extension header, so the 56 bytes of
  // headers are slots 8 to 14 and the header after them starts at slot 15.
  localparam int unsigned KT_WALK_POS_W = 5;
  localparam int unsigned KT_WALK_SLOTS = 4;  // slot starts in one beat
  localparam int unsigned KT_WALK_CLASSES = 3;  // classes a slot can be entered with

  // What the header at a position is, from the next header value naming it
  typedef enum logic [1:0] {
    WALK_OPTS  = 2'd0,  // hop-by-hop, routing or destination options
    WALK_FRAG  = 2'd1,  // fragment header
    WALK_PORTS = 2'd2,  // TCP or UDP
    WALK_END   = 2'd3   // any other header ends the walk
  } kt_walk_cls_e;

  // How a walk that enters a beat leaves it
  typedef enum logic [1:0] {
    EXIT_LATER  = 2'd0,  // next header lies in a later beat
    EXIT_DONE   = 2'd1,  // L4 state decided
    EXIT_OFFSET = 2'd2,  // fragment offset in bytes 0 and 1 of the next beat
    EXIT_DPORT  = 2'd3   // destination port in bytes 0 and 1 of the next beat
  } kt_walk_exit_e;

  typedef struct packed {
    kt_walk_exit_e            exit;
    kt_l4_state_e             l4_state;   // EXIT_DONE
    logic                     read;       // a header was read, proto is its next header
    logic [1:0]               read_slot;  // slot of the last header read
    logic [1:0]               port_slot;  // slot of the ports, present or pending
    logic [KT_WALK_POS_W-1:0] next_pos;   // EXIT_LATER and EXIT_OFFSET
    kt_walk_cls_e             next_cls;
  } kt_walk_step_t;

  // One beat of the walk: the outcome for each slot and class it can be
  // entered with, and the bytes the record takes from the beat
  typedef struct packed {
    kt_walk_step_t [KT_WALK_SLOTS-1:0][KT_WALK_CLASSES-1:0] step;
    logic [KT_WALK_SLOTS-1:0][3:0][7:0]                     slot_bytes;  // first four of each slot
    logic [KT_WALK_POS_W-1:0]                               base;        // position of slot 0
    logic [1:0][7:0]                                        carry;       // bytes 0 and 1
    logic                                                   carry_have;  // both in the frame
  } kt_walk_beat_t;

  // Frame fields from the first beat that the parser's own stages do not keep
  typedef struct packed {
    logic three_tags;  // a TPID after two VLAN tags
    logic eth_short;   // frame ends before its ethertype
    logic v4_first;    // IPv4 fragment offset 0
  } kt_walk_head_t;

  // ---------------------------------------------------------------------------
  // FLOW STATE
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KT_VAR_EXP_W-1:0] exp;
    logic [KT_VAR_MAN_W-1:0] man;
  } kt_var_t;

  typedef struct packed {
    logic [KT_MEAN_W-1:0] len_mean;
    kt_var_t              len_var;
    logic [KT_MEAN_W-1:0] iat_mean;
    kt_var_t              iat_var;
  } kt_stats_t;

  localparam int unsigned KT_STATS_W = $bits(kt_stats_t);
  localparam int unsigned KT_ENTRY_W = 192;
  localparam int unsigned KT_ENTRY_RSVD_W = KT_ENTRY_W - 1 - KT_TAG_W - KT_CNT_W - KT_TIME_W - KT_STATS_W;

  typedef struct packed {
    logic                       valid;
    logic [KT_TAG_W-1:0]        tag;
    logic [KT_CNT_W-1:0]        count;
    logic [KT_TIME_W-1:0]       last;
    kt_stats_t                  stats;
    logic [KT_ENTRY_RSVD_W-1:0] rsvd;
  } kt_entry_t;

  // ---------------------------------------------------------------------------
  // UPDATE PIPELINE TO FEATURE ALU (valid at c3)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    kt_alu_kind_e           kind;
    logic [KT_SAMPLE_W-1:0] len;    // length sample
    logic [KT_SAMPLE_W-1:0] iat;    // IAT sample, ALU_UPDATE only
    logic [KT_CNT_W-1:0]    count;  // packets of the flow before this op
    logic [KT_WEXP_W-1:0]   wexp;
    logic [KT_FWD_W-1:0]    fwd;    // 0: state from stats_i, d: from the op d slots older
  } kt_alu_op_t;

  // ---------------------------------------------------------------------------
  // FEATURE ALU RESULT (valid at c15)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                   valid;
    kt_stats_t              stats;          // state after this op, the writeback value
    kt_stats_t              prior;          // forwarded state before this op, for victim export
    logic [KT_SAMPLE_W-1:0] len_mean_code;  // tree features of stats
    logic [KT_SAMPLE_W-1:0] len_var_code;
    logic [KT_SAMPLE_W-1:0] iat_mean_code;
    logic [KT_SAMPLE_W-1:0] iat_var_code;
  } kt_alu_res_t;

  // ---------------------------------------------------------------------------
  // ENTROPY ESTIMATOR
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    valid;
    logic [KT_WIN_W-1:0]     payload;
    logic [KT_WIN_CNT_W-1:0] pay_bytes;
    kt_ent_m_e               ent_m;
    logic [KT_ENT_N_W-1:0]   ent_n;
    logic [KT_SAMPLE_W-1:0]  thr;
  } kt_ent_req_t;

  typedef struct packed {
    logic                   valid;
    logic [KT_SAMPLE_W-1:0] value;    // Q0.16, 0xFFFF when invalid
    logic                   invalid;
    logic                   low;
  } kt_ent_res_t;

  // ---------------------------------------------------------------------------
  // TREE INPUT AND VERDICT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic no_program;
    logic bank;
    logic parse_err;
    logic not_keyed;
    logic no_l4;
    logic ent_invalid;
    logic ent_low;
    logic exp_phase;
    logic victim;
    logic new_flow;
  } kt_vflags_t;

  localparam int unsigned KT_VRD_RSVD_W = KT_VRD_W - $bits(
      kt_vflags_t
  ) - KT_SEQ_W - 8 - KT_ACTION_W - KT_CLASS_W - KT_FLOW_W;

  typedef struct packed {
    logic [KT_VRD_RSVD_W-1:0]   rsvd;
    kt_vflags_t                 flags;
    logic [KT_SEQ_W-1:0]        seq;
    logic [7:0]                 entropy;
    logic [KT_ACTION_W-1:0]     action;
    logic [KT_CLASS_W-1:0]      cls;
    logic [KT_FLOW_W-1:0] flow;
  } kt_verdict_t;

  typedef logic [KT_FEATURES-1:0][KT_SAMPLE_W-1:0] kt_feat_vec_t;

  typedef struct packed {
    logic         valid;
    logic         bank;
    logic         bank_valid;
    kt_feat_vec_t feat;
    kt_verdict_t  vrd;         // class, action and no_program filled by the tree
  } kt_tree_in_t;

  // Tree node as stored
  typedef struct packed {
    logic                 leaf;
    logic [KT_FSEL_W-1:0] fsel;
    logic [KT_THR_W-1:0]  thr;   // leaf: {action, class} in the low bits
  } kt_node_t;

  // ---------------------------------------------------------------------------
  // EXPORT RECORD
  // ---------------------------------------------------------------------------
  localparam int unsigned KT_EXP_RSVD_W = KT_EXP_W - 2 - KT_FLOW_W - KT_TAG_W - KT_CNT_W - KT_TIME_W
      - KT_STATS_W - KT_TIME_W - KT_SEQ_W;

  typedef struct packed {
    logic [KT_EXP_RSVD_W-1:0]   rsvd;
    logic [KT_SEQ_W-1:0]        next_seq;
    logic [KT_TIME_W-1:0]       op_time;
    kt_stats_t                  stats;
    logic [KT_TIME_W-1:0]       last;
    logic [KT_CNT_W-1:0]        count;
    logic [KT_TAG_W-1:0]        tag;
    logic [KT_FLOW_W-1:0] flow;
    kt_exp_reason_e             reason;
  } kt_export_t;

  // ---------------------------------------------------------------------------
  // COUNTER EVENTS
  // ---------------------------------------------------------------------------
  // Each unit drives its own fields and leaves the rest zero, the top ORs them
  typedef struct packed {
    logic                 rx_pkt;
    logic [KT_PORT_W-1:0] rx_port;
    logic                 rx_stall;
    logic                 not_keyed;
    logic                 no_l4;
    logic                 parse_err;
    logic                 late_keep;
    logic                 len_sat;
    logic                 hit;
    logic                 new_flow;
    logic                 evicted;
    logic                 aged;
    logic                 flushed;
    logic                 ent_low;
    logic                 vrd_out;
    logic                 exp_out;
  } kt_evt_t;

endpackage
