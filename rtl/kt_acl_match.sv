// Rule memory, candidate comparator and lowest-priority pick.
`include "kt_assert.svh"

module kt_acl_match
  import kt_pkg::*;
  import kt_acl_pkg::*;
#(
  parameter int unsigned Levels = KA_LEVELS,  // the walk's, which sets the read cycles
  parameter int unsigned Slots = KA_SLOTS,
  localparam int unsigned SlotW = $clog2(Slots)
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic [KA_PHASE_W-1:0] phase_i,

  // Leaves from the walk
  input logic         res_valid_i,
  input ka_walk_res_t res_i,

  // Rule row writes
  input  logic                 rule_wr_valid_i,
  input  logic     [SlotW-1:0] rule_wr_slot_i,
  input  ka_rule_t             rule_wr_row_i,
  output logic                 rule_wr_done_o,
  output logic                 force_slot_o,

  // Verdicts to the queue
  output logic    push_o,
  output ka_avd_t avd_o,

  output ka_evt_t evt_o
);

  // Rule reads 0, 1 and 2 of a lookup fall in cycles 17, 18 and 19 after its
  // issue, which are these phases of the grid. Each level fewer moves them two
  // cycles earlier.
  localparam int unsigned LastRead = KA_LAST_READ - KA_LEVEL_CYCLES * (KA_LEVELS - Levels);
  localparam logic [KA_PHASE_W-1:0] Read0Phase = KA_PHASE_W'((LastRead - 2) % KA_SLOT);
  localparam logic [KA_PHASE_W-1:0] Read1Phase = KA_PHASE_W'((LastRead - 1) % KA_SLOT);
  localparam logic [KA_PHASE_W-1:0] Read2Phase = KA_PHASE_W'(LastRead % KA_SLOT);

  typedef struct packed {
    logic [KA_LEAF_SLOTS-1:0]                needed;
    logic [KA_LEAF_SLOTS-1:0][KA_SLOT_W-1:0] slots;
  } reads_t;

  // A lookup while its rules are read and compared
  typedef struct packed {
    ka_issue_t    issue;
    logic         error;
    kt_full_key_t key;
  } lookup_t;

  typedef struct packed {
    logic [KA_ADDR_W-1:0]     saddr_diff;     // differing bits under the prefix
    logic [KA_ADDR_W-1:0]     daddr_diff;
    logic [KA_PRIORITY_W-1:0] rule_priority;
    logic [KA_RULE_ID_W-1:0]  rule_id;
    logic [KA_ACTION_W-1:0]   action;
  } compare_t;

  typedef struct packed {
    logic                     hit;
    logic [KA_PRIORITY_W-1:0] rule_priority;
    logic [KA_RULE_ID_W-1:0]  rule_id;
    logic [KA_ACTION_W-1:0]   action;
  } candidate_t;

  // ---------------------------------------------------------------------------
  // READ PLAN
  // ---------------------------------------------------------------------------
  // Read k serves T0 slot k below q0 and T1 slot k - q0 below q0 + q1, so T0
  // is always compared first.
  reads_t plan;
  reads_t plan_q;
  logic cur_valid_q;
  lookup_t cur_q;

  always_comb begin
    logic [KA_QUOTA_W:0] k_t1;
    plan = '0;
    for (int k = 0; k < KA_LEAF_SLOTS; k++) begin
      k_t1 = (KA_QUOTA_W + 1)'(k) - (KA_QUOTA_W + 1)'(res_i.issue.quota.q0);
      if (k < 32'(res_i.issue.quota.q0)) begin
        plan.needed[k] = k < 32'(res_i.leaf0.count);
        plan.slots[k]  = res_i.leaf0.slots[k];
      end else begin
        plan.needed[k] = (k_t1 < (KA_QUOTA_W + 1)'(res_i.issue.quota.q1)) &&
            (k_t1 < (KA_QUOTA_W + 1)'(res_i.leaf1.count));
        unique case (k_t1[KA_QUOTA_W-1:0])
          2'd0:    plan.slots[k] = res_i.leaf1.slots[0];
          2'd1:    plan.slots[k] = res_i.leaf1.slots[1];
          default: plan.slots[k] = res_i.leaf1.slots[2];
        endcase
      end
    end
    if (!res_valid_i || (res_i.issue.kind != KT_FRAME_IP)) begin
      plan.needed = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_q      <= '0;
      cur_valid_q <= 1'b0;
    end else if (phase_i == Read0Phase) begin
      plan_q      <= plan;
      cur_valid_q <= res_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_i == Read0Phase && res_valid_i) begin
      cur_q.issue <= res_i.issue;
      cur_q.error <= res_i.error;
      cur_q.key   <= res_i.key;
    end
  end

  // ---------------------------------------------------------------------------
  // RULE MEMORY
  // ---------------------------------------------------------------------------
  logic                     read_needed;
  logic     [KA_SLOT_W-1:0] read_slot;
  logic                     rule_we;
  ka_rule_t                 rule_rdata;

  always_comb begin
    read_needed = 1'b0;
    read_slot   = plan.slots[0];
    unique case (phase_i)
      Read0Phase: begin
        read_needed = plan.needed[0];
        read_slot   = plan.slots[0];
      end
      Read1Phase: begin
        read_needed = plan_q.needed[1];
        read_slot   = plan_q.slots[1];
      end
      Read2Phase: begin
        read_needed = plan_q.needed[2];
        read_slot   = plan_q.slots[2];
      end
      default: ;
    endcase
  end

  // A pending row takes any cycle that no lookup reads in
  assign rule_we        = rule_wr_valid_i && !read_needed;
  assign rule_wr_done_o = rule_we;

  // Below the package's size only the low bits of a slot are used
  kt_ram_sp #(
      .Depth(Slots),
      .Width(KA_RULE_W)
  ) u_rules (
    .clk_i  (clk_i),
    .req_i  (read_needed || rule_we),
    .we_i   (rule_we),
    .addr_i (rule_we ? rule_wr_slot_i : SlotW'(read_slot)),
    .wdata_i(rule_wr_row_i),
    .rdata_o(rule_rdata)
  );

  // ---------------------------------------------------------------------------
  // FORCED WRITE SLOT
  // ---------------------------------------------------------------------------
  logic [KA_WAIT_W-1:0] wait_q;
  logic                 forced_q;

  assign force_slot_o = (phase_i == '0) && rule_wr_valid_i && !rule_we && !forced_q &&
      (wait_q == KA_WAIT_W'(KA_FORCE_WRITE));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q   <= '0;
      forced_q <= 1'b0;
    end else if (!rule_wr_valid_i || rule_we) begin
      wait_q   <= '0;
      forced_q <= 1'b0;
    end else if (phase_i == '0) begin
      if (force_slot_o) begin
        forced_q <= 1'b1;
      end else if (wait_q != KA_WAIT_W'(KA_FORCE_WRITE)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // COMPARE, FIRST CYCLE
  // ---------------------------------------------------------------------------
  // Prefix masks from the lengths, range and field checks
  logic read_valid_q;
  logic compare_valid_d, compare_valid_q;
  compare_t compare_d, compare_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_needed;
    end
  end

  function automatic logic [KA_ADDR_W-1:0] prefix_mask(logic [KA_PREFIX_LEN_W-1:0] length);
    logic [KA_ADDR_W-1:0] mask;
    for (int i = 0; i < KA_ADDR_W; i++) begin
      mask[i] = 32'(length) > (KA_ADDR_W - 1 - i);
    end
    return mask;
  endfunction

  always_comb begin
    logic sport_ok;
    logic dport_ok;
    logic ranges_full;
    logic state_ok;
    logic l4_ok;
    logic fields_ok;

    sport_ok = (cur_q.key.sport >= rule_rdata.sport_lo) && (cur_q.key.sport <= rule_rdata.sport_hi);
    dport_ok = (cur_q.key.dport >= rule_rdata.dport_lo) && (cur_q.key.dport <= rule_rdata.dport_hi);
    ranges_full = (rule_rdata.sport_lo == '0) && (rule_rdata.sport_hi == '1) && (rule_rdata.dport_lo == '0) &&
        (rule_rdata.dport_hi == '1);
    unique case (cur_q.key.l4_state)
      KT_L4_PRESENT: state_ok = rule_rdata.l4_states[0];
      KT_L4_ABSENT:  state_ok = rule_rdata.l4_states[1];
      KT_L4_UNKNOWN: state_ok = rule_rdata.l4_states[2];
      default:       state_ok = 1'b0;
    endcase
    l4_ok = state_ok && (ranges_full || (cur_q.key.l4_state == KT_L4_PRESENT));
    fields_ok = rule_rdata.versions[cur_q.key.ipv6] && (rule_rdata.proto_any || (rule_rdata.proto == cur_q.key.proto)) &&
        sport_ok && dport_ok && l4_ok && rule_rdata.port_mask[cur_q.key.port];

    compare_valid_d = read_valid_q && fields_ok;
    compare_d.saddr_diff = (cur_q.key.saddr ^ rule_rdata.saddr) & prefix_mask(rule_rdata.slen);
    compare_d.daddr_diff = (cur_q.key.daddr ^ rule_rdata.daddr) & prefix_mask(rule_rdata.dlen);
    compare_d.rule_priority = rule_rdata.rule_priority;
    compare_d.rule_id = rule_rdata.rule_id;
    compare_d.action = rule_rdata.action;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= compare_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    compare_q <= compare_d;
  end

  // Reserved key and row bits are ignored
  logic unused_reserved;
  assign unused_reserved = ^{cur_q.key.reserved, rule_rdata.reserved};

  // ---------------------------------------------------------------------------
  // COMPARE, SECOND CYCLE
  // ---------------------------------------------------------------------------
  candidate_t result_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_q <= '0;
    end else begin
      result_q.hit <= compare_valid_q && !(|compare_q.saddr_diff) && !(|compare_q.daddr_diff);
      result_q.rule_priority <= compare_q.rule_priority;
      result_q.rule_id <= compare_q.rule_id;
      result_q.action <= compare_q.action;
    end
  end

  // ---------------------------------------------------------------------------
  // PICK
  // ---------------------------------------------------------------------------
  // Results of reads 0 to 2 arrive in cycles 20 to 22 after issue. A strict
  // compare keeps the earlier read on equal priorities.
  localparam logic [KA_PHASE_W-1:0] FirstResultPhase = KA_PHASE_W'((LastRead + 1) % KA_SLOT);

  candidate_t best_q;
  logic       done_valid_q;
  lookup_t    done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      best_q       <= '0;
      done_valid_q <= 1'b0;
    end else begin
      if (phase_i == FirstResultPhase) begin
        best_q       <= result_q;
        done_valid_q <= cur_valid_q;
      end else if (result_q.hit && (!best_q.hit || result_q.rule_priority < best_q.rule_priority))
      begin
        best_q <= result_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (phase_i == FirstResultPhase) begin
      done_q <= cur_q;
    end
  end

  // ---------------------------------------------------------------------------
  // VERDICT
  // ---------------------------------------------------------------------------
  // The best candidate is final in cycle 23, the first result phase again
  logic looked_up;

  assign push_o    = (phase_i == FirstResultPhase) && done_valid_q;
  assign looked_up = (done_q.issue.kind == KT_FRAME_IP);

  always_comb begin
    avd_o              = '0;
    avd_o.hit          = looked_up && best_q.hit;
    avd_o.rule_id      = avd_o.hit ? best_q.rule_id : '0;
    avd_o.action       = avd_o.hit ? best_q.action : done_q.issue.default_action;
    avd_o.generation   = done_q.issue.generation;
    avd_o.non_ip       = (done_q.issue.kind == KT_FRAME_NON_IP);
    avd_o.unparsed     = (done_q.issue.kind == KT_FRAME_UNPARSED);
    avd_o.unprogrammed = done_q.issue.unprogrammed;
    avd_o.error        = looked_up && done_q.error;
    avd_o.l4_state     = looked_up ? done_q.key.l4_state : KT_L4_PRESENT;
    avd_o.ipv6         = looked_up && done_q.key.ipv6;
    avd_o.port         = done_q.key.port;
  end

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  always_comb begin
    evt_o             = '0;
    evt_o.forced_slot = force_slot_o;
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  `KT_ASSERT(leaves_on_grid, res_valid_i |-> (phase_i == Read0Phase))
  `KT_ASSERT(no_write_in_read, rule_we |-> !read_needed)
  `KT_ASSERT(rule_write_lands, rule_wr_valid_i |-> ##[0:KA_RULE_LAND_MAX-1] rule_wr_done_o)
  `KT_ASSERT(forced_slot_free, force_slot_o |-> ##(LastRead-2) !read_needed)
  `KT_ASSERT(push_known, push_o |-> !$isunknown(avd_o))
  `KT_ASSERT_KNOWN(control_known, {read_needed, rule_we, force_slot_o, push_o})
  `KT_COVER(forced_slot, force_slot_o)
  `KT_COVER(three_reads, res_valid_i && (&plan.needed))
  `KT_COVER(rule_write_beside_lookup, rule_we && cur_valid_q)

endmodule
