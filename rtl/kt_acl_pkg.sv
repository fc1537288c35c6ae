// Types and widths of the prefix and range ACL.
package kt_acl_pkg;

  import kt_pkg::*;

  // ---------------------------------------------------------------------------
  // STREAMS AND IDENTITY
  // ---------------------------------------------------------------------------
  localparam int unsigned KA_AVD_W = 64;
  localparam int unsigned KA_ID_VALUE = 32'h4B41_0102;
  localparam int unsigned KA_ACTION_W = 8;
  localparam int unsigned KA_RULE_ID_W = 16;
  localparam int unsigned KA_PRIORITY_W = 16;
  localparam int unsigned KA_GEN_W = 8;
  localparam int unsigned KA_PORTS = 4;
  localparam int unsigned KA_L4_STATES = 3;

  // ---------------------------------------------------------------------------
  // MEMORIES
  // ---------------------------------------------------------------------------
  localparam int unsigned KA_ROW_W = 39;  // one 2,048 x 39 macro column
  localparam int unsigned KA_LEVELS = 7;  // level memories, the roots are registers
  localparam int unsigned KA_LEVEL_W = $clog2(KA_LEVELS + 1);
  localparam int unsigned KA_NODES = 2048;  // per level
  localparam int unsigned KA_NODE_ADDR_W = $clog2(KA_NODES);
  localparam int unsigned KA_SLOTS = 2048;
  localparam int unsigned KA_SLOT_W = $clog2(KA_SLOTS);
  localparam int unsigned KA_RULE_COLS = 11;
  localparam int unsigned KA_RULE_W = KA_RULE_COLS * KA_ROW_W;
  localparam int unsigned KA_TREES = 2;
  localparam int unsigned KA_LEAF_SLOTS = 3;

  // ---------------------------------------------------------------------------
  // TREE NODE FIELDS
  // ---------------------------------------------------------------------------
  localparam int unsigned KA_CHUNK_SEL_W = 5;
  localparam int unsigned KA_SHIFT_W = 4;
  localparam int unsigned KA_WIDTH_W = 4;
  localparam int unsigned KA_WIDTH_MAX = 11;
  localparam int unsigned KA_COUNT_W = 2;
  localparam int unsigned KA_QUOTA_W = 2;

  // ---------------------------------------------------------------------------
  // TIMING
  // ---------------------------------------------------------------------------
  localparam int unsigned KA_SLOT = 3;
  localparam int unsigned KA_FORCE_WRITE = 63;  // slots a rule row waits before a forced slot
  localparam int unsigned KA_KEY_DEPTH = 8;
  localparam int unsigned KA_ADMIT_D = 4;  // keys queued or being built
  localparam int unsigned KA_OUT_DEPTH = 16;
  localparam int unsigned KA_LEVEL_CYCLES = 2;
  localparam int unsigned KA_LATENCY_MAX = 64;  // first beat to verdict, outputs ready
  localparam int unsigned KA_NODE_LAND_MAX = 3;  // cycles from pending to memory
  localparam int unsigned KA_RULE_LAND_MAX = 216;
  localparam int unsigned KA_WAIT_MAX = 224;  // longest APB access phase

  // ---------------------------------------------------------------------------
  // NODE ROW
  // ---------------------------------------------------------------------------
  // An internal node's children form a block of 2^width nodes aligned to its
  // size, so the child address is base OR the selected chunk bits.
  typedef struct packed {
    logic [12:0]               reserved;
    logic [KA_CHUNK_SEL_W-1:0] chunk;
    logic [KA_SHIFT_W-1:0]     shift;
    logic [KA_WIDTH_W-1:0]     width;
    logic                      reserved_base;
    logic [KA_NODE_ADDR_W-1:0] base;
  } ka_inner_t;

  typedef struct packed {
    logic [2:0]                              reserved;
    logic [KA_COUNT_W-1:0]                   count;
    logic [KA_LEAF_SLOTS-1:0][KA_SLOT_W-1:0] slots;     // slot 0 in the low bits
  } ka_leaf_t;

  typedef union packed {
    ka_inner_t inner;
    ka_leaf_t  leaf;
  } ka_node_body_u;

  typedef struct packed {
    logic          is_leaf;
    ka_node_body_u body;
  } ka_node_t;

  localparam ka_node_t KA_EMPTY_LEAF = '{is_leaf: 1'b1, body: '0};

  // Field rules of an internal node. An aligned block always ends inside its
  // level, so the end needs no check of its own.
  function automatic logic ka_inner_legal(
      logic [KA_CHUNK_SEL_W-1:0] chunk, logic [KA_SHIFT_W-1:0] shift, logic [KA_WIDTH_W-1:0] width,
      logic [KA_NODE_ADDR_W-1:0] base);
    logic [KA_NODE_ADDR_W-1:0] low_bits;
    low_bits = KA_NODE_ADDR_W'((1 << width) - 1);
    return (32'(chunk) < KT_CHUNKS) && (width != '0) && (32'(width) <= KA_WIDTH_MAX) &&
        (32'(shift) + 32'(width) <= KT_CHUNK_W) && ((base & low_bits) == '0);
  endfunction

  // ---------------------------------------------------------------------------
  // RULE ROW
  // ---------------------------------------------------------------------------
  // Row bits [39c +: 39] sit in rule macro c
  localparam int unsigned KA_ADDR_W = 128;
  localparam int unsigned KA_PREFIX_LEN_W = 8;
  localparam int unsigned KA_PREFIX_LEN_MAX = 128;
  localparam int unsigned KA_L4_PORT_W = 16;

  localparam int unsigned KA_RULE_RSVD_W = KA_RULE_W - 2 - 2 * (KA_ADDR_W + KA_PREFIX_LEN_W) -
      (8 + 1) - 4 * KA_L4_PORT_W - KA_PORTS - KA_L4_STATES - KA_PRIORITY_W - KA_RULE_ID_W -
      KA_ACTION_W;

  typedef struct packed {
    logic [KA_RULE_RSVD_W-1:0]  reserved;
    logic [KA_ACTION_W-1:0]     action;
    logic [KA_RULE_ID_W-1:0]    rule_id;
    logic [KA_PRIORITY_W-1:0]   rule_priority;  // lowest value wins
    logic [1:0]                 versions;       // bit 0 IPv4, bit 1 IPv6
    logic [KA_L4_STATES-1:0]    l4_states;      // bit s accepts kt_l4_state_e value s
    logic [KA_PORTS-1:0]        port_mask;
    logic                       proto_any;
    logic [7:0]                 proto;
    logic [KA_L4_PORT_W-1:0]    dport_hi;
    logic [KA_L4_PORT_W-1:0]    dport_lo;
    logic [KA_L4_PORT_W-1:0]    sport_hi;
    logic [KA_L4_PORT_W-1:0]    sport_lo;
    logic [KA_PREFIX_LEN_W-1:0] dlen;
    logic [KA_PREFIX_LEN_W-1:0] slen;
    logic [KA_ADDR_W-1:0]       daddr;
    logic [KA_ADDR_W-1:0]       saddr;
  } ka_rule_t;

  // ---------------------------------------------------------------------------
  // PROGRAM
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KA_QUOTA_W-1:0] q1;
    logic [KA_QUOTA_W-1:0] q0;
  } ka_quota_t;

  typedef struct packed {
    ka_node_t               root0;
    ka_node_t               root1;
    ka_quota_t              quota;
    logic [KA_ACTION_W-1:0] miss_action;
    logic [KA_ACTION_W-1:0] non_ip_action;
    logic [KA_ACTION_W-1:0] unparsed_action;
  } ka_program_t;

  localparam ka_program_t KA_PROGRAM_RESET = '{
      root0: KA_EMPTY_LEAF,
      root1: KA_EMPTY_LEAF,
      quota: '0,
      miss_action: '0,
      non_ip_action: '0,
      unparsed_action: '0
  };

  // ---------------------------------------------------------------------------
  // VERDICT
  // ---------------------------------------------------------------------------
  localparam int unsigned KA_AVD_RSVD_W = KA_AVD_W - KA_RULE_ID_W - KA_ACTION_W - KA_GEN_W - 5 -
      $bits(
      kt_l4_state_e
  ) - 1 - 2;

  typedef struct packed {
    logic [KA_AVD_RSVD_W-1:0] reserved;
    logic [1:0]               port;
    logic                     ipv6;
    kt_l4_state_e             l4_state;
    logic                     error;         // a walk met an illegal node
    logic                     unprogrammed;  // issued before the first commit
    logic                     unparsed;
    logic                     non_ip;
    logic                     hit;
    logic [KA_GEN_W-1:0]      generation;
    logic [KA_ACTION_W-1:0]   action;
    logic [KA_RULE_ID_W-1:0]  rule_id;
  } ka_avd_t;

  // ---------------------------------------------------------------------------
  // COUNTER EVENTS
  // ---------------------------------------------------------------------------
  // One bit per event, each high for one cycle per event
  typedef struct packed {
    logic verdict;      // a verdict sent on m_avd
    logic hit;
    logic miss;         // kind IP without hit
    logic non_ip;
    logic unparsed;
    logic node_error;
    logic forced_slot;  // an issue slot left empty for a rule row
    logic commit;       // a commit taking effect
  } ka_evt_t;

  // ---------------------------------------------------------------------------
  // REGISTER OFFSETS
  // ---------------------------------------------------------------------------
  localparam int unsigned KA_APB_ADDR_W = 12;

  localparam logic [11:0] KA_REG_ID = 12'h000;
  localparam logic [11:0] KA_REG_CTRL = 12'h004;
  localparam logic [11:0] KA_REG_STATUS = 12'h008;
  localparam logic [11:0] KA_REG_COMMIT = 12'h00C;
  localparam logic [11:0] KA_REG_QUOTA = 12'h010;
  localparam logic [11:0] KA_REG_MISS_ACTION = 12'h014;
  localparam logic [11:0] KA_REG_NON_IP_ACTION = 12'h018;
  localparam logic [11:0] KA_REG_UNPARSED_ACTION = 12'h01C;
  localparam logic [11:0] KA_REG_ROOT0_LO = 12'h020;
  localparam logic [11:0] KA_REG_ROOT0_HI = 12'h024;
  localparam logic [11:0] KA_REG_ROOT1_LO = 12'h028;
  localparam logic [11:0] KA_REG_ROOT1_HI = 12'h02C;
  localparam logic [11:0] KA_REG_NODE_INDEX = 12'h040;
  localparam logic [11:0] KA_REG_NODE_LO = 12'h044;
  localparam logic [11:0] KA_REG_NODE_HI = 12'h048;
  localparam logic [11:0] KA_REG_RULE_SLOT = 12'h060;
  localparam logic [11:0] KA_REG_RULE_WORD = 12'h080;  // word w at 0x080 + 4w
  localparam int unsigned KA_RULE_WORDS = (KA_RULE_W + 31) / 32;
  localparam logic [11:0] KA_REG_COUNTER = 12'h100;  // counter n at 0x100 + 8n, low word first

  typedef enum logic [3:0] {
    KA_CNT_VERDICTS     = 4'd0,
    KA_CNT_HITS         = 4'd1,
    KA_CNT_MISSES       = 4'd2,
    KA_CNT_NON_IP       = 4'd3,
    KA_CNT_UNPARSED     = 4'd4,
    KA_CNT_NODE_ERRORS  = 4'd5,
    KA_CNT_IN_STALLS    = 4'd6,
    KA_CNT_FORCED_SLOTS = 4'd7,
    KA_CNT_COMMITS      = 4'd8
  } ka_counter_e;

  localparam int unsigned KA_COUNTERS = 9;
  localparam int unsigned KA_COUNTER_W = 64;

  // STATUS bits
  localparam int unsigned KA_STATUS_OLD_LIVE = 0;
  localparam int unsigned KA_STATUS_PROGRAMMED = 1;
  localparam int unsigned KA_STATUS_NODE_PENDING = 2;
  localparam int unsigned KA_STATUS_RULE_PENDING = 3;
  localparam int unsigned KA_STATUS_GEN_LSB = 8;

  // NODE_INDEX fields
  localparam int unsigned KA_INDEX_W = 16;
  localparam int unsigned KA_INDEX_LEVEL_LSB = 16;

  // ---------------------------------------------------------------------------
  // LOOKUP PIPELINE
  // ---------------------------------------------------------------------------
  localparam int unsigned KA_IDS = 8;  // keys held in the walk's key store
  localparam int unsigned KA_ID_W = $clog2(KA_IDS);
  localparam int unsigned KA_PHASE_W = 2;
  localparam int unsigned KA_WALK_CYCLES = 17;  // issue to both leaves, T1 one cycle behind T0
  localparam int unsigned KA_LAST_READ = 19;  // cycle of the last rule read after issue
  localparam int unsigned KA_PUSH_CYCLE = 23;  // cycle of the verdict queue write after issue
  localparam int unsigned KA_WAIT_W = $clog2(KA_FORCE_WRITE + 1);

  // A tree walk in flight; the leaf is valid once done is set
  typedef struct packed {
    logic                      valid;  // a key issued, looked up or not
    logic                      tree;   // 1 for T1
    logic [KA_ID_W-1:0]        id;
    logic [KA_QUOTA_W-1:0]     quota;  // leaf limit of this tree
    logic                      done;
    logic                      error;
    logic [KA_NODE_ADDR_W-1:0] addr;   // node to read in the next level
    ka_leaf_t                  leaf;
  } ka_walk_tok_t;

  // What issue took for a key, kept in the walk's store by lookup id
  typedef struct packed {
    kt_frame_kind_e         kind;
    logic [KA_GEN_W-1:0]    generation;
    logic                   unprogrammed;
    logic [KA_ACTION_W-1:0] default_action;  // MISS, NON_IP or UNPARSED by kind
    ka_quota_t              quota;
  } ka_issue_t;

  // Walk to match: both leaves of one lookup, in cycle 17 after issue
  typedef struct packed {
    ka_issue_t    issue;
    logic         error;  // either walk met an illegal node
    ka_leaf_t     leaf0;  // count 0 after an error
    ka_leaf_t     leaf1;
    kt_full_key_t key;
  } ka_walk_res_t;

endpackage
