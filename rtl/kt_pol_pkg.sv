// Types and widths of the policer and pacing engine.
package kt_pol_pkg;

  import kt_pkg::*;

  // ---------------------------------------------------------------------------
  // STREAMS AND REGISTERS
  // ---------------------------------------------------------------------------
  localparam int unsigned KP_PVD_W = 128;
  localparam int unsigned KP_ID_VALUE = 32'h4B50_0101;

  // ---------------------------------------------------------------------------
  // FLOW TABLE
  // ---------------------------------------------------------------------------
  localparam int unsigned KP_SUBS = 2;  // sub-tables, one candidate set of a flow in each
  localparam int unsigned KP_SUB_W = $clog2(KP_SUBS);
  localparam int unsigned KP_SETS = 2048;  // sets of one sub-table
  localparam int unsigned KP_SET_W = $clog2(KP_SETS);
  localparam int unsigned KP_WAYS = 6;
  localparam int unsigned KP_WAY_W = $clog2(KP_WAYS);
  localparam int unsigned KP_PAIRS = KP_SUBS * KP_SETS * KP_WAYS;
  localparam int unsigned KP_PAIR_W = $clog2(KP_PAIRS);
  localparam int unsigned KP_TAG_W = 24;

  // ---------------------------------------------------------------------------
  // TIME AND METERS
  // ---------------------------------------------------------------------------
  // A TAT is u40.6 ns modulo 2^40 ns. Differences are signed over the full
  // width, so they hold +-2^39 ns.
  localparam int unsigned KP_FRAC_W = 6;
  localparam int unsigned KP_TAT_INT_W = 40;
  localparam int unsigned KP_TAT_W = KP_TAT_INT_W + KP_FRAC_W;
  localparam int unsigned KP_RANGE_LOG2 = 32;  // profile limit, ns
  localparam int unsigned KP_STEP_LOG2 = 29;  // forward time step, ns

  // Byte time T = man * 2^(exp - 24) ns per byte
  localparam int unsigned KP_MAN_W = 16;
  localparam int unsigned KP_EXP_W = 5;
  localparam int unsigned KP_T_FRAC = 24;
  localparam int unsigned KP_TOL_W = 30;  // tolerance or horizon, ns
  localparam int unsigned KP_INC_W = KP_RANGE_LOG2 + KP_FRAC_W + 1;  // L x T of an accepted profile
  localparam int unsigned KP_DELAY_W = KP_TOL_W;

  localparam int unsigned KP_LEN_W = 14;  // frame bytes, saturating
  localparam int unsigned KP_LEN_MAX = (1 << KP_LEN_W) - 1;

  localparam int unsigned KP_PROFILES = 16;
  localparam int unsigned KP_PROF_W = $clog2(KP_PROFILES);
  localparam int unsigned KP_CLASSES = 1 << KT_CLASS_W;

  // ---------------------------------------------------------------------------
  // PIPELINE
  // ---------------------------------------------------------------------------
  localparam int unsigned KP_SLOT = 3;
  localparam int unsigned KP_FORCE_SCRUB = 63;  // packet slots before a forced scrub slot
  localparam int unsigned KP_REC_DEPTH = 32;
  localparam int unsigned KP_OUT_DEPTH = 16;

  // ---------------------------------------------------------------------------
  // ENCODINGS
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    KP_GREEN  = 2'd0,
    KP_YELLOW = 2'd1,
    KP_RED    = 2'd2
  } kp_colour_e;

  typedef enum logic [1:0] {
    KP_DROP_NONE = 2'd0,
    KP_DROP_RED  = 2'd1,
    KP_DROP_PACE = 2'd2
  } kp_cause_e;

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [KP_TOL_W-1:0] tol;  // tolerance of a policer, horizon of a pacer
    logic [KP_EXP_W-1:0] exp;
    logic [KP_MAN_W-1:0] man;
  } kp_profile_t;

  typedef struct packed {
    logic                 red_drop;  // 1: drop red packets, 0: mark them
    logic                 b_pacer;   // 1: meter B paces, 0: peak policer
    logic                 b_en;
    logic [KP_PROF_W-1:0] b_prof;
    logic                 a_en;
    logic [KP_PROF_W-1:0] a_prof;
  } kp_class_t;

  typedef kp_class_t [KP_CLASSES-1:0] kp_class_map_t;
  typedef kp_profile_t [KP_PROFILES-1:0] kp_profile_set_t;

  // Key and port mode, sampled at the first beat
  typedef struct packed {
    logic port_mode;
    logic key_v6;
  } kp_cfg_t;

  // ---------------------------------------------------------------------------
  // JOIN RECORD (one per frame, pushed at TLAST)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                             keyed;
    logic [KP_SUBS-1:0][KP_SET_W-1:0] set;      // candidate set of each sub-table
    logic [KP_TAG_W-1:0]              tag;
    logic [KP_LEN_W-1:0]              len;
    logic                             len_sat;
    logic [KP_TAT_W-1:0]              now;      // first-beat time in TAT units
  } kp_rec_t;

  // ---------------------------------------------------------------------------
  // METER OP (rate unit to pipeline)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                en;
    logic [KP_INC_W-1:0] inc;  // L x T in TAT units
    logic [KP_TOL_W-1:0] tol;
  } kp_meter_cfg_t;

  typedef struct packed {
    logic [KT_VRD_W-1:0] vrd;
    kp_rec_t             rec;
    kp_class_t           cls;
    kp_meter_cfg_t       a;
    kp_meter_cfg_t       b;
  } kp_op_t;

  // ---------------------------------------------------------------------------
  // TABLE ENTRY (three 39-bit macro columns)
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                valid;
    logic [KP_TAG_W-1:0] tag;
    logic [KP_TAT_W-1:0] tat_a;
    logic [KP_TAT_W-1:0] tat_b;
  } kp_entry_t;

  localparam int unsigned KP_ENTRY_W = $bits(kp_entry_t);

  // ---------------------------------------------------------------------------
  // EXTENDED VERDICT
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic       pacer;      // meter B applied as a pacer
    logic       b_applied;
    logic       a_applied;
    kp_cause_e  cause;
    logic       drop;
    kp_colour_e colour;
  } kp_result_t;

  localparam int unsigned KP_PVD_RSVD_W = KP_PVD_W - KT_VRD_W - $bits(
      kp_result_t
  ) - 3 - KP_DELAY_W - KP_LEN_W;

  typedef struct packed {
    logic [KP_PVD_RSVD_W-1:0] rsvd;
    logic [KP_LEN_W-1:0]      len;
    logic [KP_DELAY_W-1:0]    delay;      // pace delay, whole ns
    logic                     len_sat;
    logic                     not_keyed;
    logic                     shared;     // metered on the class's shared pair
    kp_result_t               result;
    logic [KT_VRD_W-1:0]      vrd;
  } kp_pvd_t;

  // ---------------------------------------------------------------------------
  // COUNTER EVENTS
  // ---------------------------------------------------------------------------
  // Each unit drives its own fields and leaves the rest zero, the top ORs them
  typedef struct packed {
    logic                pvd_out;
    kp_colour_e          colour;     // with pvd_out
    logic [KP_LEN_W-1:0] len;        // with pvd_out
    logic                drop_red;
    logic                drop_pace;
    logic                shared;
    logic                unmetered;
    logic                not_keyed;
    logic                in_stall;
    logic [1:0]          scrub_inv;  // a visit can clear a way and a shared pair
    logic                time_step;
    logic                len_sat;
  } kp_evt_t;

endpackage
