// Update pipeline at a small geometry with a serial shadow of the flow table.
`include "kt_assert.svh"

module kt_pipe_formal
  import kt_pkg::*;
#(
  parameter int unsigned Sets = 4,
  parameter int unsigned Ways = 2,
  parameter int unsigned TagW = 2,  // tag bits that vary, so flows collide
  parameter int unsigned VerW = 6,  // op version carried in the statistics
  localparam int unsigned SetW = $clog2(Sets),
  localparam int unsigned WayW = $clog2(Ways)
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        meta_valid_i,
  input kt_meta_t                    meta_i,
  input kt_ent_res_t                 ent_res_i,
  input logic                        vrd_credit_i,
  input logic                        exp_credit_i,
  input logic                        flush_i,
  input logic        [KT_TIME_W-1:0] now_i,
  input logic        [KT_TIME_W-1:0] age_interval_i,
  input logic        [KT_TIME_W-1:0] age_timeout_i
);

  localparam int unsigned Slots = KT_FWD_MAX + 1;
  localparam int unsigned ResSlot = (KT_ALU_START + KT_ALU_LAT - 1) / KT_SLOT;
  localparam int unsigned EntSlot = KT_ENT_LAT / KT_SLOT;
  localparam int unsigned WbSlot = ResSlot + 1;
  localparam int unsigned Tail = WbSlot + KT_FWD_MAX;  // oldest result still forwarded
  localparam int unsigned History = KT_SLOT * KT_FWD_MAX;
  localparam int unsigned CreditW = 6;
  localparam int unsigned IdW = 4;

  // ---------------------------------------------------------------------------
  // DESIGN UNDER PROOF
  // ---------------------------------------------------------------------------
  logic                       flush_busy;
  logic                       init_done;
  logic                       meta_pop;
  kt_alu_op_t                 alu_op;
  kt_stats_t                  alu_stats;
  kt_alu_res_t                alu_res;
  kt_tree_in_t                tree;
  logic                       exp_push;
  kt_export_t                 exp_rec;
  logic        [KT_OCC_W-1:0] occupancy;
  logic                       idle;
  kt_evt_t                    evt;

  kt_update_pipe #(
      .Sets(Sets),
      .Ways(Ways)
  ) dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .now_i         (now_i),
    .age_timeout_i (age_timeout_i),
    .age_interval_i(age_interval_i),
    .flush_i       (flush_i),
    .flush_busy_o  (flush_busy),
    .init_done_o   (init_done),
    .meta_valid_i  (meta_valid_i),
    .meta_i        (meta_i),
    .meta_pop_o    (meta_pop),
    .ent_res_i     (ent_res_i),
    .alu_op_o      (alu_op),
    .alu_stats_o   (alu_stats),
    .alu_res_i     (alu_res),
    .tree_o        (tree),
    .exp_push_o    (exp_push),
    .exp_o         (exp_rec),
    .vrd_credit_i  (vrd_credit_i),
    .exp_credit_i  (exp_credit_i),
    .occupancy_o   (occupancy),
    .idle_o        (idle),
    .evt_o         (evt)
  );

  // Scanner grants, table ports and credit counters seen inside the design
  logic                                     scan_issue;
  kt_op_kind_e                              scan_kind;
  logic        [                  SetW-1:0] scan_set;
  logic        [                  WayW-1:0] scan_way;
  logic                                     scan_req;
  logic                                     tbl_rd;
  logic                                     tbl_wr;
  logic        [                  SetW-1:0] tbl_wr_set;
  logic        [                  Ways-1:0] tbl_wr_ways;
  kt_entry_t                                tbl_wr_entry;
  logic                                     sweep;
  logic        [$clog2(KT_VRD_DEPTH+1)-1:0] vrd_avail;
  logic        [$clog2(KT_EXP_DEPTH+1)-1:0] exp_avail;

  assign scan_issue   = dut.scan_issue;
  assign scan_kind    = dut.scan_kind;
  assign scan_set     = dut.scan_set;
  assign scan_way     = dut.scan_way;
  assign scan_req     = dut.scan_req;
  assign tbl_rd       = dut.tbl_rd;
  assign tbl_wr       = dut.tbl_wr;
  assign tbl_wr_set   = dut.tbl_wr_set;
  assign tbl_wr_ways  = dut.tbl_wr_ways;
  assign tbl_wr_entry = dut.tbl_wr_entry;
  assign sweep        = dut.sweep;
  assign vrd_avail    = dut.vrd_avail_q;
  assign exp_avail    = dut.exp_avail_q;

  // Way RAM contents, read registers and ports
  kt_entry_t [Sets-1:0][Ways-1:0] ram;
  kt_entry_t [Ways-1:0]           ram_rdata;
  logic      [Ways-1:0]           ram_req;
  logic      [Ways-1:0]           ram_we;

  for (genvar w = 0; w < Ways; w++) begin : g_ram
    for (genvar s = 0; s < Sets; s++) begin : g_set
      assign ram[s][w] = kt_entry_t'(dut.u_table.g_way[w].u_ram.g_flops.mem_q[s]);
    end
    assign ram_rdata[w] = kt_entry_t'(dut.u_table.g_way[w].u_ram.g_flops.rdata_q);
    assign ram_req[w]   = dut.u_table.g_way[w].u_ram.req_i;
    assign ram_we[w]    = dut.u_table.g_way[w].u_ram.we_i;
  end

  // Bypassed view of the set under lookup
  logic                                view_live;
  logic      [Ways-1:0]                view_valid;
  logic      [Ways-1:0]                view_match;
  logic      [Ways-1:0][ KT_TAG_W-1:0] view_tag;
  logic      [Ways-1:0][ KT_CNT_W-1:0] view_count;
  logic      [Ways-1:0][KT_TIME_W-1:0] view_last;
  logic      [Ways-1:0][KT_TIME_W-1:0] view_idle;
  kt_stats_t [Ways-1:0]                view_stats;

  assign view_live  = dut.u_table.view_live_q;
  assign view_valid = dut.u_table.view_valid_q;
  assign view_match = dut.u_table.view_match_q;
  assign view_tag   = dut.u_table.view_tag_q;
  assign view_count = dut.u_table.view_count_q;
  assign view_last  = dut.u_table.view_last_q;
  assign view_idle  = dut.u_table.view_idle_q;
  assign view_stats = dut.u_table.view_stats_q;

  // ---------------------------------------------------------------------------
  // ABSTRACT ALU
  // ---------------------------------------------------------------------------
  logic [VerW-1:0] alu_ver;
  logic [VerW-1:0] alu_prior;

  kt_pipe_formal_alu #(
      .VerW(VerW)
  ) u_alu (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .op_i   (alu_op),
    .stats_i(alu_stats),
    .ver_i  (alu_ver),
    .res_o  (alu_res),
    .prior_o(alu_prior)
  );

  // ---------------------------------------------------------------------------
  // SLOT PHASE
  // ---------------------------------------------------------------------------
  logic [1:0] phase_q;
  logic       slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= (phase_q == 2'd2) ? 2'd0 : phase_q + 2'd1;
    end
  end

  assign slot = (phase_q == 2'd0) && init_done;

  // ---------------------------------------------------------------------------
  // SHADOW TABLE AND OP RECORDS
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 valid;
    logic [TagW-1:0]      tag;
    logic [KT_CNT_W-1:0]  count;
    logic [KT_TIME_W-1:0] last;
    logic [VerW-1:0]      ver;
  } sh_entry_t;

  // Expected outcome of one op, fixed at issue
  typedef struct packed {
    kt_op_kind_e            op;
    logic                   keyed;      // packet that uses the table, or any scanner op
    logic [SetW-1:0]        set;
    logic [WayW-1:0]        way;
    logic [VerW-1:0]        ver;
    logic                   wr;
    logic                   wr_valid;
    logic [TagW-1:0]        tag;
    logic [KT_CNT_W-1:0]    count;      // count after the op
    logic [KT_TIME_W-1:0]   op_time;
    sh_entry_t              old;        // chosen way before the op
    logic                   hit;
    logic                   exp;
    logic                   exp_phase;
    logic [KT_SAMPLE_W-1:0] iat;
    logic [KT_SAMPLE_W-1:0] len;
    logic [KT_WEXP_W-1:0]   wexp;
    logic [KT_FWD_W-1:0]    fwd;
    logic [KT_SEQ_W-1:0]    seq;
    logic [KT_SEQ_W-1:0]    next_seq;
    kt_ent_res_t            ent;
  } op_rec_t;

  // What is left of an op after its writeback, while younger ops forward from it
  typedef struct packed {
    logic            wr_valid;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic [VerW-1:0] ver;
  } op_tail_t;

  sh_entry_t [    Sets-1:0][    Ways-1:0] sh_q;
  op_rec_t   [   Slots-1:0]               rec_q;  // record k: op issued k slots ago
  op_tail_t  [  Tail:Slots]               tail_q;
  sh_entry_t [    Ways-1:0]               view_exp_q;  // set of record 0 before it
  logic      [    Ways-1:0][KT_FWD_W-1:0] view_fwd_q;
  logic      [    VerW-1:0]               ver_q;
  logic      [KT_SEQ_W-1:0]               seq_q;  // seq of the next packet op

  function automatic sh_entry_t written(op_rec_t r);
    sh_entry_t e;
    e = '0;
    if (r.wr_valid) begin
      e = '{valid: 1'b1, tag: r.tag, count: r.count, last: r.op_time, ver: r.ver};
    end
    return e;
  endfunction

  function automatic logic same_entry(sh_entry_t a, sh_entry_t b);
    return (a.valid == b.valid) && (!a.valid || a == b);
  endfunction

  // ---------------------------------------------------------------------------
  // ISSUE (c0)
  // ---------------------------------------------------------------------------
  // Newest older op in flight that writes each way of the set
  function automatic logic [Ways-1:0][KT_FWD_W-1:0] fwd_of(op_rec_t [Slots-1:0] recs,
                                                           logic [SetW-1:0] set, int first);
    logic [Ways-1:0][KT_FWD_W-1:0] f;
    for (int w = 0; w < Ways; w++) begin
      f[w] = '0;
      for (int d = KT_FWD_MAX; d >= 1; d--) begin
        if (recs[first+d-1].wr && recs[first+d-1].set == set && recs[first+d-1].way == WayW'(w))
        begin
          f[w] = recs[first+d-1].wr_valid ? KT_FWD_W'(d) : '0;
        end
      end
    end
    return f;
  endfunction

  // The outcome of an op from its request fields and the state of its set
  function automatic op_rec_t settle(op_rec_t b, sh_entry_t [Ways-1:0] view,
                                     logic [Ways-1:0][KT_FWD_W-1:0] fwd,
                                     logic [KT_TIME_W-1:0] timeout);
    op_rec_t r;
    logic any_hit, any_free;
    logic [WayW-1:0] hit_way, free_way, old_way;
    logic [Ways-1:0][KT_TIME_W-1:0] idle_time;

    r          = '0;
    r.op       = b.op;
    r.keyed    = b.keyed;
    r.set      = b.set;
    r.ver      = b.ver;
    r.tag      = b.tag;
    r.op_time  = b.op_time;
    r.len      = b.len;
    r.wexp     = b.wexp;
    r.seq      = b.seq;
    r.next_seq = b.next_seq;
    r.ent      = b.ent;

    // Hit, lowest free way and the largest idle time
    any_hit    = 1'b0;
    any_free   = 1'b0;
    hit_way    = '0;
    free_way   = '0;
    old_way    = '0;
    for (int w = 0; w < Ways; w++) begin
      idle_time[w] = b.op_time - view[w].last;
      if (view[w].valid && view[w].tag == b.tag && !any_hit) begin
        any_hit = 1'b1;
        hit_way = WayW'(w);
      end
      if (!view[w].valid && !any_free) begin
        any_free = 1'b1;
        free_way = WayW'(w);
      end
    end
    for (int w = 1; w < Ways; w++) begin
      if (idle_time[w] > idle_time[old_way]) begin
        old_way = WayW'(w);
      end
    end

    if (b.op == OP_PKT && b.keyed) begin
      r.way = any_hit ? hit_way : (any_free ? free_way : old_way);
      r.hit = any_hit;
      r.exp = !any_hit && !any_free;
      r.wr = 1'b1;
      r.wr_valid = 1'b1;
      r.old = view[r.way];
      r.fwd = fwd[r.way];
      r.count = !any_hit ? KT_CNT_W'(1) : (r.old.count == '1) ? r.old.count : r.old.count + 1'b1;
      r.iat       = !any_hit ? '0
                  : (idle_time[hit_way] > KT_TIME_W'(16'hFFFF)) ? 16'hFFFF
                  : idle_time[hit_way][KT_SAMPLE_W-1:0];
      r.exp_phase = any_hit && (17'(r.old.count) >= (17'd1 << b.wexp));
    end else if (b.op == OP_AGE || b.op == OP_FLUSH) begin
      r.way = b.way;
      r.old = view[b.way];
      r.fwd = fwd[b.way];
      r.exp = r.old.valid && (b.op == OP_FLUSH || idle_time[b.way] > timeout);
      r.wr  = r.exp;
    end
    return r;
  endfunction

  logic                               issue;
  logic      [SetW-1:0]               issue_set;
  op_rec_t                            issue_req;
  op_rec_t                            issue_rec;
  sh_entry_t [Ways-1:0]               set_view;
  logic      [Ways-1:0][KT_FWD_W-1:0] set_fwd;

  assign issue     = meta_pop || scan_issue;
  assign issue_set = meta_pop ? meta_i.set[SetW-1:0] : scan_set;
  assign set_view  = sh_q[issue_set];
  assign set_fwd   = fwd_of(rec_q, issue_set, 0);

  always_comb begin
    issue_req     = '0;
    issue_req.set = issue_set;
    issue_req.ver = ver_q;
    if (meta_pop) begin
      issue_req.op       = OP_PKT;
      issue_req.keyed    = meta_i.keyed;
      issue_req.tag      = meta_i.tag[TagW-1:0];
      issue_req.op_time  = meta_i.arrival;
      issue_req.len      = meta_i.len;
      issue_req.wexp     = meta_i.wexp;
      issue_req.seq      = meta_i.seq;
      issue_req.next_seq = meta_i.seq + 1'b1;
    end else if (scan_issue) begin
      issue_req.op       = scan_kind;
      issue_req.keyed    = 1'b1;
      issue_req.way      = scan_way;
      issue_req.op_time  = now_i;
      issue_req.next_seq = seq_q;
    end
    issue_rec = settle(issue_req, set_view, set_fwd, age_timeout_i);
  end

  // Serial application at issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sh_q  <= '0;
      ver_q <= '0;
      seq_q <= '0;
    end else begin
      if (issue && issue_rec.wr) begin
        sh_q[issue_rec.set][issue_rec.way] <= written(issue_rec);
      end
      if (issue) begin
        ver_q <= ver_q + 1'b1;
      end
      if (meta_pop) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OPS IN FLIGHT
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_q      <= '0;
      tail_q     <= '0;
      view_exp_q <= '0;
      view_fwd_q <= '0;
    end else if (phase_q == 2'd0) begin
      rec_q[0] <= issue ? issue_rec : '0;
      for (int k = 1; k < Slots; k++) begin
        rec_q[k] <= rec_q[k-1];
      end
      if (rec_q[EntSlot-1].op == OP_PKT) begin
        rec_q[EntSlot].ent <= ent_res_i;
      end
      tail_q[Slots] <= '{
          wr_valid: rec_q[Slots-1].wr_valid,
          set: rec_q[Slots-1].set,
          way: rec_q[Slots-1].way,
          ver: rec_q[Slots-1].ver
      };
      for (int k = Slots + 1; k <= Tail; k++) begin
        tail_q[k] <= tail_q[k-1];
      end
      view_exp_q <= set_view;
      view_fwd_q <= set_fwd;
    end
  end

  assign alu_ver = rec_q[0].ver;

  // Writes not yet in the RAM: records 0 to 4, and record 5 in its writeback cycle
  logic [Slots-1:0] pending;
  logic [Slots-1:0] table_op;

  always_comb begin
    for (int k = 0; k < Slots; k++) begin
      pending[k]  = rec_q[k].op != OP_NONE && ((k < WbSlot) || (phase_q == 2'd1));
      table_op[k] = rec_q[k].op != OP_NONE && rec_q[k].keyed;
    end
  end

  // Table states in op order: prefix m is the RAM with the pending writes of
  // records m and older applied, so prefix Slots is the RAM and prefix 0 the
  // state after every issued op.
  sh_entry_t [Slots:0][Sets-1:0][Ways-1:0] prefix;

  always_comb begin
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        prefix[Slots][s][w] = '{
            valid: ram[s][w].valid,
            tag: ram[s][w].tag[TagW-1:0],
            count: ram[s][w].count,
            last: ram[s][w].last,
            ver: ram[s][w].stats.len_mean[VerW-1:0]
        };
      end
    end
    for (int m = Slots - 1; m >= 0; m--) begin
      prefix[m] = prefix[m+1];
      if (pending[m] && rec_q[m].wr) begin
        prefix[m][rec_q[m].set][rec_q[m].way] = written(rec_q[m]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ENVIRONMENT
  // ---------------------------------------------------------------------------
  // Records held downstream whose credit has not come back
  logic [  CreditW-1:0] vrd_out_q;
  logic [  CreditW-1:0] exp_out_q;
  logic [KT_TIME_W-1:0] timeout_q;
  logic                 started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vrd_out_q <= '0;
      exp_out_q <= '0;
      started_q <= 1'b0;
      timeout_q <= '0;
    end else begin
      vrd_out_q <= vrd_out_q + CreditW'(tree.valid) - CreditW'(vrd_credit_i);
      exp_out_q <= exp_out_q + CreditW'(exp_push) - CreditW'(exp_credit_i);
      started_q <= 1'b1;
      timeout_q <= age_timeout_i;
    end
  end

  logic env_meta_ok;
  logic env_credit_ok;
  logic env_ent_ok;
  logic env_timeout_ok;

  // Consecutive sequence numbers and a small tag space
  assign env_meta_ok = !meta_valid_i || (meta_i.seq == seq_q && meta_i.tag[KT_TAG_W-1:TagW] == '0);

  // A credit comes back only for a record handed downstream earlier
  assign env_credit_ok = (!vrd_credit_i || vrd_out_q != '0) && (!exp_credit_i || exp_out_q != '0);

  // Entropy results KT_ENT_LAT cycles after each packet issue
  assign env_ent_ok = ent_res_i.valid == (phase_q == 2'd0 && rec_q[EntSlot-1].op == OP_PKT);

  // The age timeout is a register that does not change under traffic
  assign env_timeout_ok = !started_q || age_timeout_i == timeout_q;

`ifdef KT_FORMAL
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    assume (env_meta_ok);
    assume (env_credit_ok);
    assume (env_ent_ok);
    assume (env_timeout_ok);
  end
`else
  `KT_ASSERT_ALWAYS(env_meta, env_meta_ok)
  `KT_ASSERT_ALWAYS(env_credit, env_credit_ok)
  `KT_ASSERT_ALWAYS(env_ent, env_ent_ok)
  `KT_ASSERT_ALWAYS(env_timeout, env_timeout_ok)
`endif

  // ---------------------------------------------------------------------------
  // EXPECTED RECORDS AT WRITEBACK (c16)
  // ---------------------------------------------------------------------------
  function automatic kt_entry_t entry_of(sh_entry_t e);
    kt_entry_t r;
    r = '0;
    if (e.valid) begin
      r.valid          = 1'b1;
      r.tag            = KT_TAG_W'(e.tag);
      r.count          = e.count;
      r.last           = e.last;
      r.stats.len_mean = KT_MEAN_W'(e.ver);
    end
    return r;
  endfunction

  function automatic kt_export_t export_of(op_rec_t r);
    kt_export_t x;
    x                = '0;
    x.reason         = (r.op == OP_PKT) ? EXP_EVICTED : (r.op == OP_AGE) ? EXP_AGED : EXP_FLUSHED;
    x.flow           = {KT_SET_W'(r.set), KT_WAY_W'(r.way)};
    x.tag            = KT_TAG_W'(r.old.tag);
    x.count          = r.old.count;
    x.last           = r.old.last;
    x.stats.len_mean = KT_MEAN_W'(r.old.ver);
    x.op_time        = r.op_time;
    x.next_seq       = r.next_seq;
    return x;
  endfunction

  op_rec_t    wb_rec;
  logic       wb_cycle;
  kt_entry_t  issue_entry;
  kt_export_t issue_export;

  assign wb_rec       = rec_q[WbSlot];
  assign wb_cycle     = phase_q == 2'd1 && wb_rec.op != OP_NONE;
  assign issue_entry  = entry_of(written(issue_rec));
  assign issue_export = export_of(issue_rec);

  // ---------------------------------------------------------------------------
  // PROPERTY 1: ORDERING
  // ---------------------------------------------------------------------------
  // After the sweep the only table writes are writebacks, each KT_WB_CYCLE
  // cycles after its op issued, so they come in issue order, one per slot.
  logic op_write;

  assign op_write = tbl_wr && !sweep;

  `KT_ASSERT_ALWAYS(issue_in_phase0, !issue || phase_q == 2'd0)
  `KT_ASSERT_ALWAYS(issue_after_sweep, !issue || init_done)
  `KT_ASSERT_ALWAYS(one_issue, !(meta_pop && scan_issue))
  `KT_ASSERT_ALWAYS(wb_when_due, op_write == (wb_cycle && wb_rec.wr))
  `KT_ASSERT_ALWAYS(wb_not_phase0, !op_write || phase_q != 2'd0)
  `KT_ASSERT_ALWAYS(
      wb_target, !op_write || (tbl_wr_set == wb_rec.set && tbl_wr_ways == Ways'(1) << wb_rec.way))
  `KT_ASSERT_ALWAYS(wb_data, !op_write || tbl_wr_entry == entry_of(written(wb_rec)))
  `KT_ASSERT_ALWAYS(sweep_until_init, sweep == !init_done)

  for (genvar w = 0; w < Ways; w++) begin : g_ram_port
    // A write request on a RAM in a read cycle would replace the read
    `KT_ASSERT_ALWAYS(no_write_on_read, !(tbl_rd && ram_req[w] && ram_we[w]))
  end

  // ---------------------------------------------------------------------------
  // PROPERTY 2: EXCLUSIVE OWNERSHIP
  // ---------------------------------------------------------------------------
  // The RAM and every state between it and the serial state (prefix 0)
  for (genvar m = 0; m <= Slots; m++) begin : g_own
    for (genvar s = 0; s < Sets; s++) begin : g_set
      for (genvar a = 0; a < Ways; a++) begin : g_a
        for (genvar b = a + 1; b < Ways; b++) begin : g_b
          `KT_ASSERT_ALWAYS(one_way,
                            !init_done
                            || !(prefix[m][s][a].valid && prefix[m][s][b].valid
                                 && prefix[m][s][a].tag == prefix[m][s][b].tag))
        end
      end
    end
  end

  for (genvar s = 0; s < Sets; s++) begin : g_own_ram
    for (genvar a = 0; a < Ways; a++) begin : g_a
      for (genvar b = a + 1; b < Ways; b++) begin : g_b
        `KT_ASSERT_ALWAYS(
            ram_one_way,
            !init_done || !(ram[s][a].valid && ram[s][b].valid && ram[s][a].tag == ram[s][b].tag))
        `KT_ASSERT_ALWAYS(
            shadow_one_way,
            !(sh_q[s][a].valid && sh_q[s][b].valid && sh_q[s][a].tag == sh_q[s][b].tag))
      end
    end
  end

  for (genvar a = 0; a < Ways; a++) begin : g_view_own
    for (genvar b = a + 1; b < Ways; b++) begin : g_b
      `KT_ASSERT_ALWAYS(
          view_one_way,
          !view_live || !(view_valid[a] && view_valid[b] && view_tag[a] == view_tag[b]))
    end
  end

  // The bypassed view at c2 is the serial state the op was issued into
  logic view_check;

  assign view_check = phase_q == 2'd2 && table_op[0];

  for (genvar w = 0; w < Ways; w++) begin : g_view
    `KT_ASSERT_ALWAYS(view_valid_serial, !view_check || view_valid[w] == view_exp_q[w].valid)
    `KT_ASSERT_ALWAYS(view_entry_serial,
                      !view_check || !view_exp_q[w].valid
                      || (view_tag[w] == KT_TAG_W'(view_exp_q[w].tag)
                          && view_count[w] == view_exp_q[w].count
                          && view_last[w] == view_exp_q[w].last))
  end

  // The RAM with the writes in flight applied is the serial state
  for (genvar s = 0; s < Sets; s++) begin : g_serial
    for (genvar w = 0; w < Ways; w++) begin : g_way
      `KT_ASSERT_ALWAYS(table_serial, !init_done || same_entry(prefix[0][s][w], sh_q[s][w]))
      `KT_ASSERT_ALWAYS(ram_tag_range,
                        !init_done || !ram[s][w].valid || ram[s][w].tag[KT_TAG_W-1:TagW] == '0)
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTY 3: FORWARDING
  // ---------------------------------------------------------------------------
  op_rec_t alu_rec;
  op_rec_t res_rec;
  logic    alu_check;
  logic    res_check;

  assign alu_rec   = rec_q[0];
  assign alu_check = phase_q == 2'd0 && table_op[0];
  assign res_rec   = rec_q[ResSlot];
  assign res_check = phase_q == 2'd0 && table_op[ResSlot];

  `KT_ASSERT_ALWAYS(alu_when_due, alu_op.valid == alu_check)
  `KT_ASSERT_ALWAYS(alu_fwd, !alu_check || alu_op.fwd == alu_rec.fwd)
  kt_alu_kind_e alu_kind;
  logic         alu_count_ok;
  logic         alu_sample_ok;

  assign alu_kind = (alu_rec.op != OP_PKT) ? ALU_PASS : alu_rec.hit ? ALU_UPDATE : ALU_INIT;
  assign alu_count_ok = (alu_rec.op == OP_PKT && !alu_rec.hit) || !alu_rec.old.valid
                        || alu_op.count == alu_rec.old.count;
  assign alu_sample_ok = alu_rec.op != OP_PKT || (alu_op.len == alu_rec.len
                         && alu_op.wexp == alu_rec.wexp && alu_op.iat == alu_rec.iat);

  `KT_ASSERT_ALWAYS(alu_kind_serial, !alu_check || alu_op.kind == alu_kind)
  `KT_ASSERT_ALWAYS(alu_count, !alu_check || alu_count_ok)
  `KT_ASSERT_ALWAYS(alu_sample, !alu_check || alu_sample_ok)
  `KT_ASSERT_ALWAYS(prior_serial, !res_check || !res_rec.old.valid || alu_prior == res_rec.old.ver)

  // ---------------------------------------------------------------------------
  // PROPERTY 4: NOTHING LOST OR DUPLICATED
  // ---------------------------------------------------------------------------
  logic tree_due;
  logic exp_due;

  assign tree_due = wb_cycle && wb_rec.op == OP_PKT;
  assign exp_due  = wb_cycle && wb_rec.exp;

  `KT_ASSERT_ALWAYS(verdict_once, tree.valid == tree_due)
  `KT_ASSERT_ALWAYS(verdict_seq, !tree_due || tree.vrd.seq == wb_rec.seq)
  logic [KT_FLOW_W-1:0] vrd_flow;
  logic                 vrd_flags_ok;
  logic                 vrd_feat_ok;

  always_comb begin
    vrd_flow = wb_rec.keyed ? {KT_SET_W'(wb_rec.set), KT_WAY_W'(wb_rec.way)} : '0;
    vrd_flags_ok = tree.vrd.flags.new_flow == (wb_rec.keyed && !wb_rec.hit)
                   && tree.vrd.flags.victim == wb_rec.exp
                   && tree.vrd.flags.exp_phase == wb_rec.exp_phase
                   && tree.vrd.flags.not_keyed == !wb_rec.keyed
                   && tree.vrd.flags.ent_low == wb_rec.ent.low
                   && tree.vrd.flags.ent_invalid == wb_rec.ent.invalid;
    vrd_feat_ok = tree.feat[FEAT_COUNT] == (wb_rec.keyed ? wb_rec.count : '0)
                  && tree.feat[FEAT_IAT] == (wb_rec.keyed ? wb_rec.iat : '0)
                  && tree.feat[FEAT_ENTROPY] == wb_rec.ent.value
                  && tree.feat[FEAT_LEN] == wb_rec.len
                  && tree.feat[FEAT_LEN_MEAN] == (wb_rec.keyed ? KT_SAMPLE_W'(wb_rec.ver) : '0);
  end

  `KT_ASSERT_ALWAYS(verdict_flow, !tree_due || tree.vrd.flow == vrd_flow)
  `KT_ASSERT_ALWAYS(verdict_flags, !tree_due || vrd_flags_ok)
  `KT_ASSERT_ALWAYS(verdict_features, !tree_due || vrd_feat_ok)
  `KT_ASSERT_ALWAYS(export_once, exp_push == exp_due)
  `KT_ASSERT_ALWAYS(export_record, !exp_due || exp_rec == export_of(wb_rec))

  // Occupancy counts the valid entries in the RAM
  logic [KT_OCC_W-1:0] ram_valid;

  always_comb begin
    ram_valid = '0;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < Ways; w++) begin
        ram_valid = ram_valid + KT_OCC_W'(ram[s][w].valid);
      end
    end
  end

  `KT_ASSERT_ALWAYS(occupancy_exact, !init_done || occupancy == ram_valid)

  // Every credit is free, held by an op in flight or held by a queued record
  logic [CreditW-1:0] vrd_held;
  logic [CreditW-1:0] exp_held;

  always_comb begin
    vrd_held = '0;
    exp_held = '0;
    for (int k = 0; k < Slots; k++) begin
      if (pending[k] && rec_q[k].op == OP_PKT) begin
        vrd_held = vrd_held + 1'b1;
      end
      if (pending[k] && (rec_q[k].exp || (k == 0 && phase_q != 2'd0))) begin
        exp_held = exp_held + 1'b1;
      end
    end
  end

  logic vrd_sum_ok;
  logic exp_sum_ok;

  assign vrd_sum_ok = vrd_out_q <= CreditW'(KT_VRD_DEPTH)
                      && CreditW'(vrd_avail) + vrd_held + vrd_out_q == CreditW'(KT_VRD_DEPTH);
  assign exp_sum_ok = exp_out_q <= CreditW'(KT_EXP_DEPTH)
                      && CreditW'(exp_avail) + exp_held + exp_out_q == CreditW'(KT_EXP_DEPTH);

  `KT_ASSERT_ALWAYS(vrd_credit_sum, vrd_sum_ok)
  `KT_ASSERT_ALWAYS(exp_credit_sum, exp_sum_ok)

  // ---------------------------------------------------------------------------
  // PROPERTY 5: PROGRESS
  // ---------------------------------------------------------------------------
  logic [CreditW-1:0] vrd_free;
  logic [CreditW-1:0] exp_free;
  logic               pkt_ready;
  logic [        1:0] pkt_wait_q;
  logic [        6:0] scan_wait_q;

  assign vrd_free  = CreditW'(KT_VRD_DEPTH) - vrd_held - vrd_out_q;
  assign exp_free  = CreditW'(KT_EXP_DEPTH) - exp_held - exp_out_q;
  assign pkt_ready = meta_valid_i && vrd_free != '0 && exp_free != '0;

  // Slots passed by a ready packet at the head, and slots with an export
  // credit free passed by a pending scanner request. A slot without a free
  // export credit neither counts nor ends the wait.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_wait_q  <= '0;
      scan_wait_q <= '0;
    end else if (slot) begin
      pkt_wait_q <= (pkt_ready && !meta_pop) ? pkt_wait_q + 1'b1 : '0;
      if (!scan_req || scan_issue) begin
        scan_wait_q <= '0;
      end else if (exp_free != '0) begin
        scan_wait_q <= scan_wait_q + 1'b1;
      end
    end
  end

  `KT_ASSERT_ALWAYS(vrd_credit_max, CreditW'(vrd_avail) <= CreditW'(KT_VRD_DEPTH))
  `KT_ASSERT_ALWAYS(exp_credit_max, CreditW'(exp_avail) <= CreditW'(KT_EXP_DEPTH))
  `KT_ASSERT_ALWAYS(pkt_issue_bound, pkt_wait_q <= 2'd1)
  `KT_ASSERT_ALWAYS(scan_issue_bound, scan_wait_q <= 7'(KT_FORCE_SCAN))

  // ---------------------------------------------------------------------------
  // REACHABILITY
  // ---------------------------------------------------------------------------
  logic cover_hit_fwd;
  logic cover_victim_fwd;
  logic cover_flush_fwd;
  logic cover_aged;
  logic cover_both_fwd;
  logic cover_no_credit;

  // Lookups at c3 whose state comes from ops still in flight
  assign cover_hit_fwd    = alu_check && alu_rec.hit && alu_rec.fwd == KT_FWD_W'(1);
  assign cover_victim_fwd = alu_check && alu_rec.op == OP_PKT && alu_rec.exp && alu_rec.fwd != '0;
  assign cover_flush_fwd  = alu_check && alu_rec.op == OP_FLUSH && alu_rec.exp && alu_rec.fwd != '0;
  assign cover_aged       = alu_check && alu_rec.op == OP_AGE && alu_rec.exp;
  assign cover_both_fwd   = view_check && view_fwd_q[0] != '0 && view_fwd_q[Ways-1] != '0;
  assign cover_no_credit  = slot && meta_valid_i && exp_free == '0;

  `KT_COVER(hit_forwarded, cover_hit_fwd)
  `KT_COVER(victim_forwarded, cover_victim_fwd)
  `KT_COVER(flush_forwarded, cover_flush_fwd)
  `KT_COVER(aged_out, cover_aged)
  `KT_COVER(set_forwarded, cover_both_fwd)
  `KT_COVER(export_credits_out, cover_no_credit)

`ifdef KT_PIPE_REACH
  // Each reachability task keeps one of these and expects it to fail, which
  // gives the trace that reaches the case.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      reach_hit_forwarded : assert (!cover_hit_fwd);
      reach_victim_forwarded : assert (!cover_victim_fwd);
      reach_flush_forwarded : assert (!cover_flush_fwd);
      reach_aged_out : assert (!cover_aged);
      reach_set_forwarded : assert (!cover_both_fwd);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // INDUCTIVE STRENGTHENING
  // ---------------------------------------------------------------------------
  // These tie the design's own pipeline state to the records above, so that
  // the proofs close by induction over a few cycles. Bounded runs may leave
  // them out (KT_PIPE_NO_HELPERS).
`ifndef KT_PIPE_NO_HELPERS

  // Phase, sequence and reset sweep
  logic [IdW-1:0] unretired;

  always_comb begin
    unretired = '0;
    for (int k = 0; k < WbSlot; k++) begin
      unretired = unretired + IdW'(rec_q[k].op != OP_NONE);
    end
  end

  `KT_ASSERT_ALWAYS(h_phase, dut.phase_q == phase_q && phase_q != 2'd3)
  `KT_ASSERT_ALWAYS(h_next_seq, dut.next_seq_q == seq_q)
  `KT_ASSERT_ALWAYS(h_started, started_q || !init_done)
  `KT_ASSERT_ALWAYS(h_retire_id, dut.retire_id_q == dut.issue_id_q - unretired)
  `KT_ASSERT_ALWAYS(h_wb_retire, dut.wb_retire_q == wb_cycle)
  logic reset_state;

  assign reset_state = sh_q == '0 && rec_q == '0 && tail_q == '0 && vrd_out_q == '0
                       && exp_out_q == '0 && dut.occ_q == '0 && pkt_wait_q == '0
                       && scan_wait_q == '0 && u_alu.valid_q == '0;

  `KT_ASSERT_ALWAYS(h_idle_before_init, init_done || reset_state)

  for (genvar s = 0; s < Sets; s++) begin : g_h_sweep
    for (genvar w = 0; w < Ways; w++) begin : g_way
      `KT_ASSERT_ALWAYS(h_swept,
                        init_done || dut.u_scanner.sweep_set_q <= SetW'(s) || !ram[s][w].valid)
    end
  end

  // Scanner
  `KT_ASSERT_ALWAYS(h_scan_wait, scan_wait_q <= 7'(dut.u_scanner.run_q))
  `KT_ASSERT_ALWAYS(h_pkt_wait, pkt_wait_q == '0 || dut.u_scanner.run_q == '0)
  `KT_ASSERT_ALWAYS(h_flush_done, !dut.flush_done_q || !dut.u_scanner.flush_active_q)
  `KT_ASSERT_ALWAYS(h_flush_active, !dut.u_scanner.flush_active_q || dut.u_scanner.flush_busy_q)

  // The last flush op of a walk is in flight at most once, while busy
  logic [2:0] flush_last_count;

  always_comb begin
    flush_last_count = 3'(dut.flush_done_q);
    for (int k = 0; k < WbSlot; k++) begin
      flush_last_count = flush_last_count + 3'(dut.slot_q[k].flush_last);
    end
  end

  `KT_ASSERT_ALWAYS(
      h_flush_busy,
      flush_last_count == '0 || (flush_last_count == 3'd1 && dut.u_scanner.flush_busy_q))

  // Records in the design's slots
  for (genvar k = 0; k < Slots; k++) begin : g_h_slot
    op_rec_t r;
    logic    looked;  // lookup result written into the slot
    logic    is_pkt;
    logic    use_tbl;
    logic [IdW-1:0] id;

    assign r       = rec_q[k];
    assign looked  = (k > 0) || (phase_q == 2'd0);
    assign is_pkt  = r.op == OP_PKT;
    assign use_tbl = table_op[k];

    always_comb begin
      id = dut.issue_id_q;
      for (int j = 0; j <= k; j++) begin
        id = id - IdW'(rec_q[j].op != OP_NONE);
      end
    end

    `KT_ASSERT_ALWAYS(h_op, dut.slot_q[k].op == r.op)
    `KT_ASSERT_ALWAYS(h_empty, r.op != OP_NONE || (!dut.slot_q[k].wr && !dut.slot_q[k].flush_last))
    `KT_ASSERT_ALWAYS(h_issue,
                      r.op == OP_NONE
                      || (dut.slot_q[k].keyed == (is_pkt && r.keyed)
                          && dut.slot_q[k].set == r.set
                          && dut.slot_q[k].tag == KT_TAG_W'(r.tag)
                          && dut.slot_q[k].op_time == r.op_time
                          && dut.slot_q[k].seq == r.seq
                          && dut.slot_q[k].next_seq == r.next_seq
                          && dut.slot_q[k].len == r.len
                          && dut.slot_q[k].wexp == r.wexp
                          && (!is_pkt || (dut.slot_q[k].ent_value == r.ent.value
                                          && dut.slot_q[k].ent_invalid == r.ent.invalid
                                          && dut.slot_q[k].ent_low == r.ent.low))
                          && (k >= WbSlot || dut.slot_q[k].id == id)
                          && (k >= WbSlot || !dut.slot_q[k].flush_last
                              || !dut.u_scanner.flush_active_q)))
    `KT_ASSERT_ALWAYS(h_before_lookup,
                      looked || r.op == OP_NONE
                      || (dut.slot_q[k].way == (is_pkt ? '0 : r.way)
                          && !dut.slot_q[k].wr && !dut.slot_q[k].wr_valid
                          && dut.slot_q[k].count == '0 && !dut.slot_q[k].hit
                          && !dut.slot_q[k].new_flow && !dut.slot_q[k].victim
                          && !dut.slot_q[k].exp_phase && dut.slot_q[k].iat == '0
                          && !dut.slot_q[k].exp && dut.slot_q[k].reason == EXP_NONE))
    `KT_ASSERT_ALWAYS(h_after_lookup,
                      !looked || r.op == OP_NONE
                      || (dut.slot_q[k].way == r.way
                          && dut.slot_q[k].wr == r.wr && dut.slot_q[k].wr_valid == r.wr_valid
                          && dut.slot_q[k].count == r.count && dut.slot_q[k].hit == r.hit
                          && dut.slot_q[k].new_flow == (is_pkt && r.keyed && !r.hit)
                          && dut.slot_q[k].victim == (is_pkt && r.exp)
                          && dut.slot_q[k].exp_phase == r.exp_phase
                          && dut.slot_q[k].iat == r.iat && dut.slot_q[k].exp == r.exp
                          && dut.slot_q[k].reason == (!use_tbl ? EXP_NONE
                                                      : is_pkt ? EXP_EVICTED
                                                      : r.op == OP_AGE ? EXP_AGED
                                                      : EXP_FLUSHED)
                          && (!use_tbl || !r.old.valid
                              || (dut.slot_q[k].vic_tag == KT_TAG_W'(r.old.tag)
                                  && dut.slot_q[k].vic_count == r.old.count
                                  && dut.slot_q[k].vic_last == r.old.last))))

    // Records are formed by the issue rules
    `KT_ASSERT_ALWAYS(h_rec_empty, r.op != OP_NONE || r == '0)
    `KT_ASSERT_ALWAYS(h_rec_pkt,
                      !is_pkt || !r.keyed
                      || (r.wr && r.wr_valid
                          && (r.hit ? (r.old.valid && r.old.tag == r.tag && !r.exp
                                       && r.count == ((r.old.count == '1) ? r.old.count
                                                      : r.old.count + 1'b1))
                                    : (r.exp == r.old.valid && r.count == KT_CNT_W'(1)
                                       && r.iat == '0 && !r.exp_phase))))
    `KT_ASSERT_ALWAYS(h_rec_other,
                      !is_pkt || r.keyed
                      || (!r.wr && !r.wr_valid && !r.exp && !r.hit && r.way == '0
                          && r.count == '0 && r.iat == '0 && !r.exp_phase && r.fwd == '0
                          && r.old == '0))
    `KT_ASSERT_ALWAYS(h_rec_scan,
                      r.op == OP_NONE || is_pkt
                      || (r.keyed && r.wr == r.exp && !r.wr_valid && !r.hit
                          && (!r.exp || r.old.valid) && r.count == '0 && r.iat == '0
                          && !r.exp_phase && r.tag == '0 && r.seq == '0 && r.len == '0
                          && r.wexp == '0 && r.ent == '0))

    // Each op started from the state left by the ops before it
    `KT_ASSERT_ALWAYS(h_old, !pending[k] || !use_tbl || same_entry(prefix[k+1][r.set][r.way], r.old
                      ))

    // A forwarding source is the op d slots older that wrote this way
    for (genvar d = 1; d <= KT_FWD_MAX; d++) begin : g_fwd
      logic            src_valid;
      logic [SetW-1:0] src_set;
      logic [WayW-1:0] src_way;
      logic [VerW-1:0] src_ver;

      if (k + d < Slots) begin : g_rec
        assign src_valid = rec_q[k+d].wr_valid;
        assign src_set   = rec_q[k+d].set;
        assign src_way   = rec_q[k+d].way;
        assign src_ver   = rec_q[k+d].ver;
      end else begin : g_tail
        assign src_valid = tail_q[k+d].wr_valid;
        assign src_set   = tail_q[k+d].set;
        assign src_way   = tail_q[k+d].way;
        assign src_ver   = tail_q[k+d].ver;
      end

      `KT_ASSERT_ALWAYS(h_fwd_source,
                        !use_tbl || r.fwd != KT_FWD_W'(d)
                        || (src_valid && src_set == r.set && src_way == r.way
                            && r.old.valid && r.old.ver == src_ver))
    end
    `KT_ASSERT_ALWAYS(h_fwd_range, !use_tbl || r.fwd <= KT_FWD_W'(KT_FWD_MAX))
  end

  // Lookup of record 0: RAM read at c1, bypassed view at c2, ALU request at c3
  logic [Ways-1:0][KT_FWD_W-1:0] fwd_now;

  assign fwd_now = fwd_of(rec_q, rec_q[0].set, 1);

  `KT_ASSERT_ALWAYS(h_rec0_view, rec_q[0].op == OP_NONE || rec_q[0] == settle(
                    rec_q[0], view_exp_q, view_fwd_q, age_timeout_i))
  `KT_ASSERT_ALWAYS(h_view_live, view_live == (phase_q == 2'd2 && table_op[0]))

  for (genvar w = 0; w < Ways; w++) begin : g_h_view
    logic lookup;

    assign lookup = table_op[0] && phase_q != 2'd0;

    `KT_ASSERT_ALWAYS(h_view_prefix, !lookup || same_entry(prefix[1][rec_q[0].set][w], view_exp_q[w]
                      ))
    `KT_ASSERT_ALWAYS(h_view_fwd, !lookup || view_fwd_q[w] == fwd_now[w])
    `KT_ASSERT_ALWAYS(h_rdata,
                      !(lookup && phase_q == 2'd1)
                      || (ram_rdata[w].valid == ram[rec_q[0].set][w].valid
                          && ram_rdata[w].tag == ram[rec_q[0].set][w].tag
                          && ram_rdata[w].count == ram[rec_q[0].set][w].count
                          && ram_rdata[w].last == ram[rec_q[0].set][w].last
                          && ram_rdata[w].stats.len_mean[VerW-1:0]
                             == ram[rec_q[0].set][w].stats.len_mean[VerW-1:0]))
    `KT_ASSERT_ALWAYS(h_view_key,
                      !view_check || !view_exp_q[w].valid
                      || (view_match[w] == (view_exp_q[w].tag == rec_q[0].tag)
                          && view_idle[w] == rec_q[0].op_time - view_exp_q[w].last))
    `KT_ASSERT_ALWAYS(h_view_stats,
                      !view_check || !view_exp_q[w].valid
                      || view_fwd_q[w] != '0
                      || view_stats[w].len_mean[VerW-1:0] == view_exp_q[w].ver)
    `KT_ASSERT_ALWAYS(h_fwd_reg, !view_check || dut.fwd_q[w] == view_fwd_q[w])
  end

  logic view_key_ok;

  assign view_key_ok = dut.u_table.scan_q == (rec_q[0].op != OP_PKT)
                       && dut.u_table.flush_q == (rec_q[0].op == OP_FLUSH)
                       && (rec_q[0].op == OP_PKT || dut.u_table.visit_q == rec_q[0].way)
                       && dut.u_table.timeout_q == age_timeout_i;

  `KT_ASSERT_ALWAYS(h_view_scan, !view_check || view_key_ok)
  logic alu_stats_ok;

  assign alu_stats_ok = alu_rec.fwd != '0 || !alu_rec.old.valid
                        || alu_stats.len_mean[VerW-1:0] == alu_rec.old.ver;

  `KT_ASSERT_ALWAYS(h_alu_stats, !alu_check || alu_stats_ok)

  // Abstract ALU stages: stage i holds the op at cycle c(4+i)
  for (genvar k = 1; k <= ResSlot; k++) begin : g_h_alu
    for (genvar j = 0; j < KT_SLOT; j++) begin : g_phase
      localparam int unsigned Stage = KT_SLOT * k + j - KT_SLOT;
      logic at;

      // Phase 1, 2, 0 are the first, second and third cycle in a record
      assign at = phase_q == ((j == 2) ? 2'd0 : 2'(j + 1));

      `KT_ASSERT_ALWAYS(h_alu_valid, !at || u_alu.valid_q[Stage] == table_op[k])
      `KT_ASSERT_ALWAYS(h_alu_stage,
                        !at || !table_op[k]
                        || (u_alu.fwd_q[Stage] == rec_q[k].fwd
                            && u_alu.ver_q[Stage] == rec_q[k].ver
                            && u_alu.kind_q[Stage] == ((rec_q[k].op != OP_PKT) ? ALU_PASS
                                                     : rec_q[k].hit ? ALU_UPDATE : ALU_INIT)
                            && (rec_q[k].fwd != '0 || !rec_q[k].old.valid
                                || u_alu.ram_q[Stage] == rec_q[k].old.ver)))
    end
  end

  for (genvar j = 0; j < KT_SLOT; j++) begin : g_h_alu_idle
    logic at;

    assign at = phase_q == ((j == 2) ? 2'd0 : 2'(j + 1));

    // Stages that do not line up with a record in this phase are empty
    for (genvar i = 0; i < KT_ALU_LAT; i++) begin : g_stage
      if (i % KT_SLOT != j) begin : g_off
        `KT_ASSERT_ALWAYS(h_alu_gap, !at || !u_alu.valid_q[i])
      end
    end
  end

  // Result history: the result of the op in record k, m cycles ago
  for (genvar k = WbSlot; k <= Tail; k++) begin : g_h_hist
    for (genvar j = 0; j < KT_SLOT; j++) begin : g_phase
      localparam int unsigned Age = KT_SLOT * k + j + 1 - (KT_ALU_START + KT_ALU_LAT);
      logic at;
      logic wr_valid;
      logic [VerW-1:0] ver;

      assign at = phase_q == ((j == 2) ? 2'd0 : 2'(j + 1));
      if (k < Slots) begin : g_rec
        assign wr_valid = rec_q[k].wr_valid;
        assign ver      = rec_q[k].ver;
      end else begin : g_tail
        assign wr_valid = tail_q[k].wr_valid;
        assign ver      = tail_q[k].ver;
      end

      if (Age >= 1 && Age <= History) begin : g_in
        `KT_ASSERT_ALWAYS(h_hist, !at || !wr_valid || u_alu.hist_q[Age] == ver)
      end
    end
  end

  // Writeback registers outside the writeback cycle
  `KT_ASSERT_ALWAYS(
      h_wb_idle,
      wb_cycle || (!dut.wb_we_q && !dut.occ_inc_q && !dut.occ_dec_q && !dut.flush_done_q))
  logic occ_ok;

  assign occ_ok = dut.occ_inc_q == (wb_rec.op == OP_PKT && wb_rec.wr && !wb_rec.old.valid)
                  && dut.occ_dec_q == (wb_rec.op != OP_PKT && wb_rec.exp);

  `KT_ASSERT_ALWAYS(h_occ, !wb_cycle || occ_ok)

`endif  // KT_PIPE_NO_HELPERS

endmodule
