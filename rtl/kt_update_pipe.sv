// Stateful update pipeline: slot issue, set bypass, writeback and records.
`include "kt_assert.svh"

module kt_update_pipe
  import kt_pkg::*;
#(
  parameter  int unsigned Sets = KT_SETS,
  parameter  int unsigned Ways = KT_WAYS,
  localparam int unsigned SetW = $clog2(Sets),
  localparam int unsigned WayW = $clog2(Ways)
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic [KT_TIME_W-1:0] now_i,
  input  logic [KT_TIME_W-1:0] age_timeout_i,
  input  logic [KT_TIME_W-1:0] age_interval_i,
  input  logic                 flush_i,
  output logic                 flush_busy_o,
  output logic                 init_done_o,

  // Metadata FIFO head. The payload and entropy settings go from the head
  // straight to the entropy unit.
  input  logic     meta_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  kt_meta_t meta_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic     meta_pop_o,

  // Entropy result, KT_ENT_LAT cycles after issue
  input kt_ent_res_t ent_res_i,

  // Feature ALU
  output kt_alu_op_t  alu_op_o,
  output kt_stats_t   alu_stats_o,
  input  kt_alu_res_t alu_res_i,

  // Tree input and export record
  output kt_tree_in_t tree_o,
  output logic        exp_push_o,
  output kt_export_t  exp_o,

  // Output FIFO credits
  input logic vrd_credit_i,
  input logic exp_credit_i,

  // Status
  output logic    [KT_OCC_W-1:0] occupancy_o,
  output logic                   idle_o,
  output kt_evt_t                evt_o
);

  // ---------------------------------------------------------------------------
  // SLOT TIMING
  // ---------------------------------------------------------------------------
  // An op stays in record slot k during cycles c(3k+1) to c(3k+3). Slots
  // 1..KT_FWD_MAX hold every older op whose writeback is not yet in the RAM
  // when a younger op reads it.
  localparam int unsigned Slots = KT_FWD_MAX + 1;
  localparam int unsigned ResSlot = (KT_ALU_START + KT_ALU_LAT - 1) / KT_SLOT;
  localparam int unsigned EntSlot = KT_ENT_LAT / KT_SLOT;
  localparam int unsigned IdW = 4;
  localparam int unsigned VrdCreditW = $clog2(KT_VRD_DEPTH + 1);
  localparam int unsigned ExpCreditW = $clog2(KT_EXP_DEPTH + 1);

  if (KT_SLOT != 3 || KT_ALU_START != 3 || (KT_ALU_START + KT_ALU_LAT) % KT_SLOT != 0
      || KT_ENT_LAT % KT_SLOT != 0 || EntSlot > ResSlot || ResSlot + 1 != KT_FWD_MAX)
  begin : g_bad_timing
    $error("pipeline timing in kt_pkg does not fit the slot schedule");
  end

  // Flow indices carry KT_SET_W and KT_WAY_W bits
  if (Sets > KT_SETS || Ways > KT_WAYS) begin : g_bad_geometry
    $error("Sets and Ways must not exceed the flow index fields");
  end

  // ---------------------------------------------------------------------------
  // OP RECORD
  // ---------------------------------------------------------------------------
  typedef struct packed {
    kt_op_kind_e            op;
    logic                   keyed;        // packet op that uses the table
    logic                   flush_last;
    logic [IdW-1:0]         id;
    logic [SetW-1:0]        set;
    logic [WayW-1:0]        way;          // visited way, then the chosen way
    logic [KT_TAG_W-1:0]    tag;
    logic [KT_TIME_W-1:0]   op_time;
    logic [KT_SEQ_W-1:0]    seq;
    logic [KT_SEQ_W-1:0]    next_seq;
    logic [KT_PORT_W-1:0]   port;
    logic                   no_l4;
    logic                   parse_err;
    logic [KT_PROTO_W-1:0]  proto;
    logic [KT_L4PORT_W-1:0] sport;
    logic [KT_L4PORT_W-1:0] dport;
    logic [KT_SAMPLE_W-1:0] len;
    logic [KT_WEXP_W-1:0]   wexp;
    logic                   bank;
    logic                   bank_valid;
    // Lookup result
    logic                   wr;           // writes its way back
    logic                   wr_valid;     // the entry written is valid
    logic [KT_CNT_W-1:0]    count;        // count after the op
    logic                   hit;
    logic                   new_flow;
    logic                   victim;
    logic                   exp_phase;
    logic [KT_SAMPLE_W-1:0] iat;
    logic                   exp;
    kt_exp_reason_e         reason;
    logic [KT_TAG_W-1:0]    vic_tag;
    logic [KT_CNT_W-1:0]    vic_count;
    logic [KT_TIME_W-1:0]   vic_last;
    // Entropy
    logic [KT_SAMPLE_W-1:0] ent_value;
    logic                   ent_invalid;
    logic                   ent_low;
  } rec_t;

  function automatic logic uses_table(kt_op_kind_e op, logic keyed);
    return (op == OP_PKT && keyed) || op == OP_AGE || op == OP_FLUSH;
  endfunction

  // ---------------------------------------------------------------------------
  // SLOT PHASE
  // ---------------------------------------------------------------------------
  logic [1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SCANNER
  // ---------------------------------------------------------------------------
  logic                   slot_open;
  logic                   pkt_issue;
  logic                   scan_issue;
  logic                   scan_req;
  logic                   scan_owed;
  kt_op_kind_e            scan_kind;
  logic        [SetW-1:0] scan_set;
  logic        [WayW-1:0] scan_way;
  logic                   scan_last;
  logic                   sweep;
  logic        [SetW-1:0] sweep_set;
  logic                   flush_done_q;

  kt_flow_scanner #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_scanner (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .age_interval_i(age_interval_i),
    .flush_i       (flush_i),
    .flush_busy_o  (flush_busy_o),
    .init_done_o   (init_done_o),
    .sweep_o       (sweep),
    .sweep_set_o   (sweep_set),
    .slot_i        (slot_open),
    .pkt_issue_i   (pkt_issue),
    .req_o         (scan_req),
    .owed_o        (scan_owed),
    .kind_o        (scan_kind),
    .set_o         (scan_set),
    .way_o         (scan_way),
    .last_o        (scan_last),
    .grant_i       (scan_issue),
    .flush_done_i  (flush_done_q)
  );

  // ---------------------------------------------------------------------------
  // ISSUE (c0)
  // ---------------------------------------------------------------------------
  logic [VrdCreditW-1:0] vrd_avail_q;
  logic [ExpCreditW-1:0] exp_avail_q;
  logic [  KT_SEQ_W-1:0] next_seq_q;
  logic [       IdW-1:0] issue_id_q;

  assign slot_open = (phase_q == 2'd0) && init_done_o;
  assign pkt_issue  = slot_open && meta_valid_i && (vrd_avail_q != '0) && (exp_avail_q != '0)
                      && !scan_owed;
  assign scan_issue = slot_open && scan_req && (exp_avail_q != '0) && !pkt_issue;
  assign meta_pop_o = pkt_issue;

  rec_t issue_rec;

  always_comb begin
    issue_rec = '0;
    if (pkt_issue) begin
      issue_rec.op         = OP_PKT;
      issue_rec.keyed      = meta_i.keyed;
      issue_rec.set        = meta_i.set[SetW-1:0];
      issue_rec.tag        = meta_i.tag;
      issue_rec.op_time    = meta_i.arrival;
      issue_rec.seq        = meta_i.seq;
      issue_rec.next_seq   = meta_i.seq + 1'b1;
      issue_rec.port       = meta_i.port;
      issue_rec.no_l4      = meta_i.no_l4;
      issue_rec.parse_err  = meta_i.parse_err;
      issue_rec.proto      = meta_i.proto;
      issue_rec.sport      = meta_i.sport;
      issue_rec.dport      = meta_i.dport;
      issue_rec.len        = meta_i.len;
      issue_rec.wexp       = meta_i.wexp;
      issue_rec.bank       = meta_i.bank;
      issue_rec.bank_valid = meta_i.bank_valid;
    end else if (scan_issue) begin
      issue_rec.op         = scan_kind;
      issue_rec.flush_last = scan_last;
      issue_rec.set        = scan_set;
      issue_rec.way        = scan_way;
      issue_rec.op_time    = now_i;
      issue_rec.next_seq   = next_seq_q;
    end
    issue_rec.id = issue_id_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q <= '0;
      issue_id_q <= '0;
    end else begin
      if (pkt_issue) begin
        next_seq_q <= meta_i.seq + 1'b1;
      end
      if (pkt_issue || scan_issue) begin
        issue_id_q <= issue_id_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // IN-FLIGHT RECORDS
  // ---------------------------------------------------------------------------
  rec_t [Slots-1:0] slot_d, slot_q;
  rec_t look_rec;  // slot 0 with the lookup result
  logic look_en;

  always_comb begin
    slot_d = slot_q;
    if (look_en) begin
      slot_d[0] = look_rec;
    end
    if (phase_q == 2'd0) begin
      slot_d[0] = issue_rec;
      for (int s = 1; s < Slots; s++) begin
        slot_d[s] = slot_q[s-1];
      end
      slot_d[EntSlot].ent_value   = ent_res_i.value;
      slot_d[EntSlot].ent_invalid = ent_res_i.invalid;
      slot_d[EntSlot].ent_low     = ent_res_i.low;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // ---------------------------------------------------------------------------
  // SET BYPASS (c1)
  // ---------------------------------------------------------------------------
  // Each way takes the newest older op in flight that writes it, or the RAM.
  logic      [Ways-1:0]               ovl_hit;
  kt_entry_t [Ways-1:0]               ovl_entry;
  logic      [Ways-1:0][KT_FWD_W-1:0] ovl_fwd;
  logic      [Ways-1:0][KT_FWD_W-1:0] fwd_q;
  logic                               view_load;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      ovl_hit[w]   = 1'b0;
      ovl_entry[w] = '0;
      ovl_fwd[w]   = '0;
      for (int d = Slots - 1; d >= 1; d--) begin
        if (slot_q[d].wr && slot_q[d].set == slot_q[0].set && slot_q[d].way == WayW'(w)) begin
          ovl_hit[w]         = 1'b1;
          ovl_entry[w].valid = slot_q[d].wr_valid;
          ovl_entry[w].tag   = slot_q[d].tag;
          ovl_entry[w].count = slot_q[d].count;
          ovl_entry[w].last  = slot_q[d].op_time;
          ovl_fwd[w]         = slot_q[d].wr_valid ? KT_FWD_W'(d) : '0;
        end
      end
    end
  end

  assign view_load = (phase_q == 2'd1) && uses_table(slot_q[0].op, slot_q[0].keyed);

  always_ff @(posedge clk_i) begin
    if (view_load) begin
      fwd_q <= ovl_fwd;
    end
  end

  // ---------------------------------------------------------------------------
  // FLOW TABLE
  // ---------------------------------------------------------------------------
  logic                                      tbl_rd;
  logic      [       SetW-1:0]               tbl_rd_set;
  logic                                      tbl_wr;
  logic      [       SetW-1:0]               tbl_wr_set;
  logic      [       Ways-1:0]               tbl_wr_ways;
  kt_entry_t                                 tbl_wr_entry;
  logic                                      tbl_hit;
  logic      [       WayW-1:0]               tbl_hit_way;
  logic                                      tbl_evict;
  logic      [       WayW-1:0]               tbl_way;
  logic      [   KT_TAG_W-1:0]               tbl_way_tag;
  logic      [   KT_CNT_W-1:0]               tbl_way_count;
  logic      [  KT_TIME_W-1:0]               tbl_way_last;
  logic      [KT_SAMPLE_W-1:0]               tbl_way_iat;
  kt_stats_t                                 tbl_way_stats;
  logic      [       Ways-1:0][KT_CNT_W-1:0] tbl_view_count;

  logic                                      wb_we_q;
  logic      [       SetW-1:0]               wb_set_q;
  logic      [       WayW-1:0]               wb_way_q;
  kt_entry_t                                 wb_entry_q;

  assign tbl_rd     = (pkt_issue && meta_i.keyed) || scan_issue;
  assign tbl_rd_set = pkt_issue ? meta_i.set[SetW-1:0] : scan_set;

  always_comb begin
    tbl_wr       = sweep || wb_we_q;
    tbl_wr_set   = sweep ? sweep_set : wb_set_q;
    tbl_wr_ways  = sweep ? '1 : Ways'(1) << wb_way_q;
    tbl_wr_entry = sweep ? '0 : wb_entry_q;
  end

  kt_flow_table #(
      .Sets(Sets),
      .Ways(Ways)
  ) u_table (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rd_i         (tbl_rd),
    .rd_set_i     (tbl_rd_set),
    .wr_i         (tbl_wr),
    .wr_set_i     (tbl_wr_set),
    .wr_ways_i    (tbl_wr_ways),
    .wr_entry_i   (tbl_wr_entry),
    .view_load_i  (view_load),
    .key_scan_i   (slot_q[0].op != OP_PKT),
    .key_flush_i  (slot_q[0].op == OP_FLUSH),
    .key_tag_i    (slot_q[0].tag),
    .key_way_i    (slot_q[0].way),
    .key_time_i   (slot_q[0].op_time),
    .age_timeout_i(age_timeout_i),
    .ovl_hit_i    (ovl_hit),
    .ovl_entry_i  (ovl_entry),
    .hit_o        (tbl_hit),
    .hit_way_o    (tbl_hit_way),
    .evict_o      (tbl_evict),
    .way_o        (tbl_way),
    .way_tag_o    (tbl_way_tag),
    .way_count_o  (tbl_way_count),
    .way_last_o   (tbl_way_last),
    .way_iat_o    (tbl_way_iat),
    .way_stats_o  (tbl_way_stats),
    .view_count_o (tbl_view_count)
  );

  // ---------------------------------------------------------------------------
  // LOOKUP RESULT (c2)
  // ---------------------------------------------------------------------------
  logic                look_table;
  logic                look_pkt;
  logic [KT_CNT_W-1:0] hit_count;
  logic [KT_CNT_W-1:0] hit_count_next;
  logic [    Ways-1:0] exp_phase_vec;
  logic                exp_ret;

  assign look_en    = (phase_q == 2'd2) && (slot_q[0].op != OP_NONE);
  assign look_table = uses_table(slot_q[0].op, slot_q[0].keyed);
  assign look_pkt   = slot_q[0].op == OP_PKT;
  assign hit_count  = tbl_view_count[tbl_hit_way];
  assign hit_count_next = (hit_count == '1) ? hit_count : hit_count + 1'b1;

  // The flow's count before this packet against 2^wexp, one per way
  for (genvar w = 0; w < Ways; w++) begin : g_exp_phase
    assign exp_phase_vec[w] = (tbl_view_count[w] >> slot_q[0].wexp) != '0;
  end

  always_comb begin
    look_rec = slot_q[0];
    if (look_table) begin
      look_rec.way       = tbl_way;
      look_rec.exp       = tbl_evict;
      look_rec.vic_tag   = tbl_way_tag;
      look_rec.vic_count = tbl_way_count;
      look_rec.vic_last  = tbl_way_last;
      if (look_pkt) begin
        look_rec.wr        = 1'b1;
        look_rec.wr_valid  = 1'b1;
        look_rec.count     = tbl_hit ? hit_count_next : KT_CNT_W'(1);
        look_rec.hit       = tbl_hit;
        look_rec.new_flow  = !tbl_hit;
        look_rec.victim    = tbl_evict;
        look_rec.exp_phase = tbl_hit && exp_phase_vec[tbl_hit_way];
        look_rec.iat       = tbl_hit ? tbl_way_iat : '0;
        look_rec.reason    = EXP_EVICTED;
      end else begin
        look_rec.wr     = tbl_evict;
        look_rec.reason = (slot_q[0].op == OP_FLUSH) ? EXP_FLUSHED : EXP_AGED;
      end
    end
  end

  // Credit of an op that will not export
  assign exp_ret = look_en && !(look_table && tbl_evict);

  // ---------------------------------------------------------------------------
  // FEATURE ALU REQUEST (c3)
  // ---------------------------------------------------------------------------
  kt_alu_op_t alu_op_d, alu_op_q;
  kt_stats_t alu_stats_q;

  always_comb begin
    alu_op_d = '0;
    if (look_en && look_table) begin
      alu_op_d.valid = 1'b1;
      alu_op_d.len   = slot_q[0].len;
      alu_op_d.wexp  = slot_q[0].wexp;
      alu_op_d.fwd   = fwd_q[tbl_way];
      if (!look_pkt) begin
        alu_op_d.kind  = ALU_PASS;
        alu_op_d.count = tbl_way_count;
      end else if (tbl_hit) begin
        alu_op_d.kind  = ALU_UPDATE;
        alu_op_d.iat   = tbl_way_iat;
        alu_op_d.count = hit_count;
      end else begin
        alu_op_d.kind = ALU_INIT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alu_op_q <= '0;
    end else begin
      alu_op_q <= alu_op_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alu_op_d.valid) begin
      alu_stats_q <= tbl_way_stats;
    end
  end

  assign alu_op_o    = alu_op_q;
  assign alu_stats_o = alu_stats_q;

  // ---------------------------------------------------------------------------
  // WRITEBACK, EXPORT AND TREE INPUT (formed at c15, out at c16)
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  rec_t res_rec;  // wexp is spent by then
  /* verilator lint_on UNUSEDSIGNAL */
  logic retire;
  logic res_table;
  kt_tree_in_t tree_d, tree_q;
  kt_export_t exp_d, exp_q;
  logic exp_push_q;
  kt_evt_t evt_d, evt_q;
  logic occ_inc_q, occ_dec_q;

  assign res_rec   = slot_q[ResSlot];
  assign retire    = (phase_q == 2'd0) && (res_rec.op != OP_NONE);
  assign res_table = uses_table(res_rec.op, res_rec.keyed);

  // Tree input
  kt_vflags_t flags;

  always_comb begin
    flags                     = '0;
    flags.new_flow            = res_rec.new_flow;
    flags.victim              = res_rec.victim;
    flags.exp_phase           = res_rec.exp_phase;
    flags.ent_low             = res_rec.ent_low;
    flags.ent_invalid         = res_rec.ent_invalid;
    flags.no_l4               = res_rec.no_l4;
    flags.not_keyed           = !res_rec.keyed;
    flags.parse_err           = res_rec.parse_err;
    flags.bank                = res_rec.bank;

    tree_d                    = '0;
    tree_d.valid              = retire && res_rec.op == OP_PKT;
    tree_d.bank               = res_rec.bank;
    tree_d.bank_valid         = res_rec.bank_valid;
    tree_d.feat[FEAT_LEN]     = res_rec.len;
    tree_d.feat[FEAT_ENTROPY] = res_rec.ent_value;
    tree_d.feat[FEAT_SPORT]   = res_rec.sport;
    tree_d.feat[FEAT_DPORT]   = res_rec.dport;
    tree_d.feat[FEAT_PROTO]   = KT_SAMPLE_W'(res_rec.proto);
    tree_d.feat[FEAT_PORT]    = KT_SAMPLE_W'(res_rec.port);
    tree_d.feat[FEAT_FLAGS]   = KT_SAMPLE_W'(flags);
    if (res_rec.keyed) begin
      tree_d.feat[FEAT_IAT]      = res_rec.iat;
      tree_d.feat[FEAT_COUNT]    = res_rec.count;
      tree_d.feat[FEAT_LEN_MEAN] = alu_res_i.len_mean_code;
      tree_d.feat[FEAT_LEN_VAR]  = alu_res_i.len_var_code;
      tree_d.feat[FEAT_IAT_MEAN] = alu_res_i.iat_mean_code;
      tree_d.feat[FEAT_IAT_VAR]  = alu_res_i.iat_var_code;
      tree_d.vrd.flow            = {KT_SET_W'(res_rec.set), KT_WAY_W'(res_rec.way)};
    end
    tree_d.vrd.seq     = res_rec.seq;
    tree_d.vrd.entropy = res_rec.ent_value[KT_SAMPLE_W-1-:8];
    tree_d.vrd.flags   = flags;
  end

  // Export record
  always_comb begin
    exp_d          = '0;
    exp_d.reason   = res_rec.reason;
    exp_d.flow     = {KT_SET_W'(res_rec.set), KT_WAY_W'(res_rec.way)};
    exp_d.tag      = res_rec.vic_tag;
    exp_d.count    = res_rec.vic_count;
    exp_d.last     = res_rec.vic_last;
    exp_d.stats    = alu_res_i.prior;
    exp_d.op_time  = res_rec.op_time;
    exp_d.next_seq = res_rec.next_seq;
  end

  // Counter events
  always_comb begin
    evt_d          = '0;
    evt_d.hit      = retire && res_rec.hit;
    evt_d.new_flow = retire && res_rec.new_flow;
    evt_d.evicted  = retire && res_rec.op == OP_PKT && res_rec.exp;
    evt_d.aged     = retire && res_rec.op == OP_AGE && res_rec.exp;
    evt_d.flushed  = retire && res_rec.op == OP_FLUSH && res_rec.exp;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_we_q      <= 1'b0;
      exp_push_q   <= 1'b0;
      tree_q       <= '0;
      evt_q        <= '0;
      occ_inc_q    <= 1'b0;
      occ_dec_q    <= 1'b0;
      flush_done_q <= 1'b0;
    end else begin
      wb_we_q      <= retire && res_rec.wr;
      exp_push_q   <= retire && res_rec.exp;
      tree_q       <= tree_d;
      evt_q        <= evt_d;
      occ_inc_q    <= retire && res_rec.new_flow && !res_rec.victim;
      occ_dec_q    <= retire && res_rec.op != OP_PKT && res_rec.exp;
      flush_done_q <= retire && res_rec.flush_last;
    end
  end

  // An evicted way is written as all zeros
  kt_entry_t wb_entry_d;

  always_comb begin
    wb_entry_d = '0;
    if (res_rec.wr_valid) begin
      wb_entry_d.valid = 1'b1;
      wb_entry_d.tag   = res_rec.tag;
      wb_entry_d.count = res_rec.count;
      wb_entry_d.last  = res_rec.op_time;
      wb_entry_d.stats = alu_res_i.stats;
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire) begin
      wb_set_q   <= res_rec.set;
      wb_way_q   <= res_rec.way;
      wb_entry_q <= wb_entry_d;
      exp_q      <= exp_d;
    end
  end

  assign tree_o     = tree_q;
  assign exp_push_o = exp_push_q;
  assign exp_o      = exp_q;
  assign evt_o      = evt_q;

  // ---------------------------------------------------------------------------
  // CREDITS AND OCCUPANCY
  // ---------------------------------------------------------------------------
  logic [  VrdCreditW:0] vrd_avail_d;
  logic [ExpCreditW+1:0] exp_avail_d;
  logic [  KT_OCC_W-1:0] occ_q;

  assign vrd_avail_d = (VrdCreditW + 1)'(vrd_avail_q) + (VrdCreditW + 1)'(vrd_credit_i)
                       - (VrdCreditW + 1)'(pkt_issue);
  assign exp_avail_d = (ExpCreditW + 2)'(exp_avail_q) + (ExpCreditW + 2)'(exp_credit_i)
                       + (ExpCreditW + 2)'(exp_ret) - (ExpCreditW + 2)'(pkt_issue || scan_issue);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrd_avail_q <= VrdCreditW'(KT_VRD_DEPTH);
      exp_avail_q <= ExpCreditW'(KT_EXP_DEPTH);
      occ_q       <= '0;
    end else begin
      vrd_avail_q <= vrd_avail_d[VrdCreditW-1:0];
      exp_avail_q <= exp_avail_d[ExpCreditW-1:0];
      if (occ_inc_q) begin
        occ_q <= occ_q + 1'b1;
      end else if (occ_dec_q) begin
        occ_q <= occ_q - 1'b1;
      end
    end
  end

  assign occupancy_o = occ_q;

  // ---------------------------------------------------------------------------
  // IDLE
  // ---------------------------------------------------------------------------
  always_comb begin
    idle_o = !pkt_issue && !scan_issue;
    for (int s = 0; s < Slots; s++) begin
      if (slot_q[s].op != OP_NONE) begin
        idle_o = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  logic [IdW-1:0] retire_id_q;
  logic           wb_retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_id_q <= '0;
      wb_retire_q <= 1'b0;
    end else begin
      wb_retire_q <= retire;
      if (retire) begin
        retire_id_q <= retire_id_q + 1'b1;
      end
    end
  end

  `KT_ASSERT_ALWAYS(issue_phase, !(pkt_issue || scan_issue) || phase_q == 2'd0)
  `KT_ASSERT_ALWAYS(one_issue, !(pkt_issue && scan_issue))
  `KT_ASSERT_ALWAYS(issue_after_init, !(pkt_issue || scan_issue) || !sweep)
  `KT_ASSERT_ALWAYS(vrd_credit_range, vrd_avail_q <= VrdCreditW'(KT_VRD_DEPTH))
  `KT_ASSERT_ALWAYS(exp_credit_range, exp_avail_q <= ExpCreditW'(KT_EXP_DEPTH))
  `KT_ASSERT(vrd_credit_overflow, vrd_avail_d <= (VrdCreditW + 1)'(KT_VRD_DEPTH))
  `KT_ASSERT(exp_credit_overflow, exp_avail_d <= (ExpCreditW + 2)'(KT_EXP_DEPTH))
  `KT_ASSERT_ALWAYS(wb_phase, !wb_we_q || phase_q == 2'd1)
  `KT_ASSERT_ALWAYS(wb_order, !retire || res_rec.id == retire_id_q)
  `KT_ASSERT_ALWAYS(export_once, !exp_push_o || (wb_retire_q && phase_q == 2'd1))
  `KT_ASSERT_ALWAYS(verdict_once, !tree_o.valid || (wb_retire_q && phase_q == 2'd1))
  `KT_ASSERT_ALWAYS(alu_request_phase, !alu_op_o.valid || phase_q == 2'd0)
  `KT_ASSERT(alu_result_on_time, retire && res_table |-> alu_res_i.valid)
  `KT_ASSERT(entropy_on_time, phase_q == 2'd0 && slot_q[EntSlot-1].op == OP_PKT |-> ent_res_i.valid)
  `KT_ASSERT_ALWAYS(occupancy_range, !occ_inc_q || occ_q < KT_OCC_W'(Sets * Ways))
  `KT_ASSERT_ALWAYS(occupancy_floor, !occ_dec_q || occ_q != '0)
  `KT_ASSERT_KNOWN(ctrl_known, {meta_pop_o, exp_push_o, tree_o.valid, alu_op_o.valid, idle_o,
                                flush_busy_o, init_done_o})

  `KT_COVER(hit_forwarded,
            alu_op_o.valid && alu_op_o.kind == ALU_UPDATE && alu_op_o.fwd == KT_FWD_W'(1))
  `KT_COVER(miss_victim_in_flight,
            look_en && look_pkt && look_table && tbl_evict && fwd_q[tbl_way] != '0)
  `KT_COVER(scan_victim_in_flight, look_en && !look_pkt && tbl_evict && fwd_q[tbl_way] != '0)
  `KT_COVER(
      insert_bypassed,
      look_en && look_pkt && tbl_hit && tbl_way_count == KT_CNT_W'(1) && fwd_q[tbl_way] == KT_FWD_W'(1))

endmodule
