// APB4 register file: configuration, tree program banks, commands, status and counters.
`include "kt_assert.svh"

module kt_regs
  import kt_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // APB4
  input  logic [KT_APB_ADDR_W-1:0] paddr_i,
  input  logic                     psel_i,
  input  logic                     penable_i,
  input  logic                     pwrite_i,
  input  logic [KT_APB_DATA_W-1:0] pwdata_i,
  input  logic [              3:0] pstrb_i,
  input  logic [              2:0] pprot_i,
  output logic [KT_APB_DATA_W-1:0] prdata_o,
  output logic                     pready_o,
  output logic                     pslverr_o,

  // Configuration and commands
  output kt_cfg_t                 cfg_o,
  output logic    [KT_TIME_W-1:0] age_timeout_o,
  output logic    [KT_TIME_W-1:0] age_interval_o,
  output logic                    flush_o,
  output logic                    first_hold_o,    // first beats wait

  // Status
  input logic                   flush_busy_i,
  input logic                   init_done_i,
  input logic    [KT_OCC_W-1:0] occupancy_i,
  input logic                   parser_busy_i,
  input logic                   meta_valid_i,
  input logic                   pipe_idle_i,
  input logic                   tree_done_i,
  input logic                   tree_bank_i,
  input kt_evt_t                evt_i,

  // Tree node window (shadow bank)
  output logic                         node_we_o,
  output logic                         node_bank_o,
  output logic     [KT_NODE_IDX_W-1:0] node_idx_o,
  output kt_node_t                     node_wdata_o,
  output logic                         node_rbank_o,
  output logic     [KT_NODE_IDX_W-1:0] node_ridx_o,
  input  kt_node_t                     node_rdata_i
);

  // ---------------------------------------------------------------------------
  // MAP
  // ---------------------------------------------------------------------------
  localparam int unsigned AddrW = KT_APB_ADDR_W;
  localparam int unsigned DataW = KT_APB_DATA_W;

  localparam logic [AddrW-1:0] AddrId = 12'h000;
  localparam logic [AddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [AddrW-1:0] AddrEntThr = 12'h008;
  localparam logic [AddrW-1:0] AddrTscale = 12'h00C;
  localparam logic [AddrW-1:0] AddrAgeTimeout = 12'h010;
  localparam logic [AddrW-1:0] AddrAgeInterval = 12'h014;
  localparam logic [AddrW-1:0] AddrCmd = 12'h018;
  localparam logic [AddrW-1:0] AddrStatus = 12'h01C;
  localparam logic [AddrW-1:0] AddrOccupancy = 12'h020;
  localparam logic [AddrW-1:0] AddrInflight = 12'h024;

  localparam logic [AddrW-1:0] CntBase = 12'h100;
  localparam logic [1:0] NodePage = 2'b01;  // node window at 0x400
  localparam logic [3:0] StrbAll = 4'hF;

  localparam logic [DataW-1:0] IdValue = 32'h4B54_0100;

  // CTRL fields
  localparam int unsigned CtrlPortModeBit = 0;
  localparam int unsigned CtrlKeyV6Bit = 1;
  localparam int unsigned CtrlEntMLsb = 2;
  localparam int unsigned CtrlEntNLsb = 4;
  localparam int unsigned CtrlWexpLsb = 8;
  localparam logic [KT_ENT_N_W-1:0] EntNReset = 4'd8;
  localparam logic [KT_WEXP_W-1:0] WexpReset = 4'd10;
  localparam logic [1:0] EntMReserved = 2'd3;

  // CMD bits
  localparam int unsigned CmdFlushBit = 0;
  localparam int unsigned CmdCommitBit = 1;

  // STATUS bits
  localparam int unsigned StInitDone = 0;
  localparam int unsigned StFlushBusy = 1;
  localparam int unsigned StActiveBank = 2;
  localparam int unsigned StBank0Valid = 3;
  localparam int unsigned StBank1Valid = 4;
  localparam int unsigned StShadowBusy = 5;
  localparam int unsigned StIdle = 6;

  // NODE fields
  localparam int unsigned NodeLeafBit = 31;
  localparam int unsigned NodeFselLsb = 16;

  // In-flight counts, bank 0 in INFLIGHT bits 7:0 and bank 1 in bits 15:8
  localparam int unsigned InflightW = 8;
  localparam int unsigned Banks = 2;

  // Counter c has its low word at 0x100 + 8c and its high word 4 above
  localparam int unsigned CntRxPkts = 0;
  localparam int unsigned CntRxPort0 = 1;
  localparam int unsigned CntRxStalls = 5;
  localparam int unsigned CntNotKeyed = 6;
  localparam int unsigned CntNoL4 = 7;
  localparam int unsigned CntParseErr = 8;
  localparam int unsigned CntLateKeep = 9;
  localparam int unsigned CntLenSat = 10;
  localparam int unsigned CntHits = 11;
  localparam int unsigned CntNewFlows = 12;
  localparam int unsigned CntEvicted = 13;
  localparam int unsigned CntAged = 14;
  localparam int unsigned CntFlushed = 15;
  localparam int unsigned CntEntLow = 16;
  localparam int unsigned CntVerdicts = 17;
  localparam int unsigned CntExports = 18;
  localparam int unsigned NumCounters = 19;

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                        access;
  logic                        wr_en;

  logic                        sel_id;
  logic                        sel_ctrl;
  logic                        sel_ent_thr;
  logic                        sel_tscale;
  logic                        sel_age_timeout;
  logic                        sel_age_interval;
  logic                        sel_cmd;
  logic                        sel_status;
  logic                        sel_occupancy;
  logic                        sel_inflight;
  logic                        sel_node;
  logic                        mapped;
  logic                        read_only;
  logic                        value_err;

  logic                        port_mode_q;
  logic                        key_v6_q;
  kt_ent_m_e                   ent_m_q;
  logic      [ KT_ENT_N_W-1:0] ent_n_q;
  logic      [  KT_WEXP_W-1:0] wexp_q;
  logic      [KT_SAMPLE_W-1:0] ent_thr_q;
  logic      [KT_TSCALE_W-1:0] tscale_q;
  logic      [  KT_TIME_W-1:0] age_timeout_q;
  logic      [  KT_TIME_W-1:0] age_interval_q;
  logic flush_d, flush_q;

  logic [            1:0] wr_ent_m;
  logic [ KT_ENT_N_W-1:0] wr_ent_n;
  logic [  KT_WEXP_W-1:0] wr_wexp;
  logic [KT_TSCALE_W-1:0] wr_tscale;
  logic                   wr_flush;
  logic                   wr_commit;
  logic                   ctrl_bad;
  logic                   tscale_bad;
  logic                   tscale_locked;
  logic                   cmd_bad;
  logic                   parser_busy_q;
  logic                   empty_idle;
  logic                   flush_busy;
  logic                   first_hold_d;
  logic                   first_hold_q;

  logic                   active_q;
  logic [      Banks-1:0] bank_valid_q;
  logic [  InflightW-1:0] inflight_d    [Banks];
  logic [  InflightW-1:0] inflight_q    [Banks];
  logic [      Banks-1:0] bank_inc;
  logic [      Banks-1:0] bank_dec;
  logic                   shadow;
  logic                   shadow_busy;
  logic                   commit;

  logic [NumCounters-1:0] cnt_inc;
  logic [NumCounters-1:0] cnt_inc_q;

  logic [      DataW-1:0] status;
  logic [      DataW-1:0] rdata;

  // ---------------------------------------------------------------------------
  // APB ACCESS
  // ---------------------------------------------------------------------------
  kt_apb_completer #(
      .NumCounters(NumCounters),
      .CntAddW    (1),
      .CntBase    (CntBase),
      .HoldMax    (0)
  ) u_apb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .paddr_i     (paddr_i),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .hold_i      (1'b0),
    .mapped_i    (mapped),
    .read_only_i (read_only),
    .write_only_i(1'b0),
    .refuse_i    (pwrite_i && value_err),
    .rdata_i     (rdata),
    .access_o    (access),
    .wr_en_o     (wr_en),
    .rd_en_o     (),
    .cnt_add_i   (cnt_inc_q)
  );

  // ADDRESS DECODE
  always_comb begin
    sel_id = (paddr_i == AddrId);
    sel_ctrl = (paddr_i == AddrCtrl);
    sel_ent_thr = (paddr_i == AddrEntThr);
    sel_tscale = (paddr_i == AddrTscale);
    sel_age_timeout = (paddr_i == AddrAgeTimeout);
    sel_age_interval = (paddr_i == AddrAgeInterval);
    sel_cmd = (paddr_i == AddrCmd);
    sel_status = (paddr_i == AddrStatus);
    sel_occupancy = (paddr_i == AddrOccupancy);
    sel_inflight = (paddr_i == AddrInflight);
    sel_node         = (paddr_i[11:10] == NodePage) && (paddr_i[1:0] == 2'b00)
        && (paddr_i[9:2] != KT_NODE_IDX_W'(KT_TREE_NODES));

    mapped = sel_id || sel_ctrl || sel_ent_thr || sel_tscale || sel_age_timeout || sel_age_interval
        || sel_cmd || sel_status || sel_occupancy || sel_inflight || sel_node;
    read_only = sel_id || sel_status || sel_occupancy || sel_inflight;
  end

  // WRITE CHECKS
  assign wr_ent_m = pwdata_i[CtrlEntMLsb+:2];
  assign wr_ent_n = pwdata_i[CtrlEntNLsb+:KT_ENT_N_W];
  assign wr_wexp = pwdata_i[CtrlWexpLsb+:KT_WEXP_W];
  assign wr_tscale = pwdata_i[KT_TSCALE_W-1:0];
  assign wr_flush = pwdata_i[CmdFlushBit];
  assign wr_commit = pwdata_i[CmdCommitBit];

  // A flush pulse in flight counts as busy until the walk reports it
  assign flush_busy = flush_busy_i || flush_q;

  // The parser's busy flag includes a first beat accepted in the same cycle.
  // It is registered to keep the receive stream out of the APB response. A
  // record pushed in the cycle before is in the queue by now, so together
  // with meta_valid_i the flag still covers every packet in the parser and
  // the queue.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parser_busy_q <= 1'b0;
    end else begin
      parser_busy_q <= parser_busy_i;
    end
  end

  assign empty_idle = (occupancy_i == '0) && !parser_busy_q && !meta_valid_i && pipe_idle_i;

  always_comb begin
    ctrl_bad = (wr_ent_m == EntMReserved)
        || (wr_ent_n < KT_ENT_N_W'(KT_ENT_N_MIN)) || (wr_ent_n > KT_ENT_N_W'(KT_ENT_N_MAX))
        || (wr_wexp < KT_WEXP_W'(KT_WEXP_MIN)) || (wr_wexp > KT_WEXP_W'(KT_WEXP_MAX));
    tscale_locked = (wr_tscale != tscale_q) && !empty_idle;
    tscale_bad = (wr_tscale > KT_TSCALE_W'(KT_TSCALE_MAX)) || tscale_locked;
    cmd_bad = (wr_flush && flush_busy) || (wr_commit && shadow_busy);

    value_err = (sel_ctrl && ctrl_bad) || (sel_tscale && tscale_bad) || (sel_cmd && cmd_bad)
        || (sel_node && shadow_busy);
  end

  // ---------------------------------------------------------------------------
  // CONFIGURATION
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_mode_q    <= 1'b0;
      key_v6_q       <= 1'b0;
      ent_m_q        <= ENT_M_64;
      ent_n_q        <= EntNReset;
      wexp_q         <= WexpReset;
      ent_thr_q      <= '0;
      tscale_q       <= '0;
      age_timeout_q  <= '1;
      age_interval_q <= '0;
    end else if (wr_en) begin
      if (sel_ctrl) begin
        port_mode_q <= pwdata_i[CtrlPortModeBit];
        key_v6_q    <= pwdata_i[CtrlKeyV6Bit];
        ent_m_q     <= kt_ent_m_e'(wr_ent_m);
        ent_n_q     <= wr_ent_n;
        wexp_q      <= wr_wexp;
      end
      if (sel_ent_thr) begin
        ent_thr_q <= pwdata_i[KT_SAMPLE_W-1:0];
      end
      if (sel_tscale) begin
        tscale_q <= wr_tscale;
      end
      if (sel_age_timeout) begin
        age_timeout_q <= pwdata_i;
      end
      if (sel_age_interval) begin
        age_interval_q <= pwdata_i;
      end
    end
  end

  always_comb begin
    cfg_o            = '0;
    cfg_o.port_mode  = port_mode_q;
    cfg_o.key_v6     = key_v6_q;
    cfg_o.ent_m      = ent_m_q;
    cfg_o.ent_n      = ent_n_q;
    cfg_o.ent_thr    = ent_thr_q;
    cfg_o.wexp       = wexp_q;
    cfg_o.tscale     = tscale_q;
    cfg_o.bank       = active_q;
    cfg_o.bank_valid = bank_valid_q[active_q];
  end

  assign age_timeout_o = age_timeout_q;
  assign age_interval_o = age_interval_q;

  // FLUSH COMMAND
  assign flush_d = wr_en && sel_cmd && wr_flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush_d;
    end
  end

  assign flush_o      = flush_q;

  // TSCALE HOLD
  // First beats wait in every cycle that follows a cycle in which a TSCALE
  // write is selected and not completed, which covers the access phase of
  // every TSCALE write. No packet can then sample the old scale in the cycle
  // the new one is stored. The reset value covers a write held in reset.
  assign first_hold_d = psel_i && pwrite_i && sel_tscale && !(penable_i && pready_o);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_hold_q <= 1'b1;
    end else begin
      first_hold_q <= first_hold_d;
    end
  end

  assign first_hold_o = first_hold_q;

  // ---------------------------------------------------------------------------
  // PROGRAM BANKS
  // ---------------------------------------------------------------------------
  // A packet counts on the bank it sampled at first-beat acceptance, which is
  // still the old bank when a commit completes in the same cycle.
  assign shadow       = !active_q;
  assign shadow_busy  = (inflight_q[shadow] != '0);
  assign commit       = wr_en && sel_cmd && wr_commit;

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      bank_inc[b]   = evt_i.rx_pkt && (active_q == 1'(b));
      bank_dec[b]   = tree_done_i && (tree_bank_i == 1'(b));
      inflight_d[b] = inflight_q[b];
      if (bank_inc[b] && !bank_dec[b]) begin
        inflight_d[b] = inflight_q[b] + 1'b1;
      end else if (bank_dec[b] && !bank_inc[b]) begin
        inflight_d[b] = inflight_q[b] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      bank_valid_q <= '0;
      for (int b = 0; b < Banks; b++) begin
        inflight_q[b] <= '0;
      end
    end else begin
      if (commit) begin
        active_q             <= shadow;
        bank_valid_q[shadow] <= 1'b1;
      end
      for (int b = 0; b < Banks; b++) begin
        inflight_q[b] <= inflight_d[b];
      end
    end
  end

  // NODE WINDOW
  // Index and data are registered in every cycle. APB holds them from the
  // setup phase to the end of the access, so in an access phase the
  // registers match the bus, and the tree's decode and data fan-out start at
  // a flop. The enable is the node case of wr_en, written without the value
  // checks of the other registers.
  function automatic kt_node_t node_of(logic [DataW-1:0] word);
    kt_node_t node;
    node      = '0;
    node.leaf = word[NodeLeafBit];
    node.fsel = word[NodeFselLsb+:KT_FSEL_W];
    node.thr  = word[KT_THR_W-1:0];
    return node;
  endfunction

  logic     [KT_NODE_IDX_W-1:0] node_idx_q;
  kt_node_t                     node_wdata_q;

  always_ff @(posedge clk_i) begin
    node_idx_q   <= paddr_i[KT_NODE_IDX_W+1:2];
    node_wdata_q <= node_of(pwdata_i);
  end

  assign node_we_o    = access && pwrite_i && sel_node && (pstrb_i == StrbAll) && !shadow_busy;
  assign node_bank_o  = shadow;
  assign node_idx_o   = node_idx_q;
  assign node_wdata_o = node_wdata_q;
  assign node_rbank_o = shadow;
  assign node_ridx_o  = node_idx_q;

  // ---------------------------------------------------------------------------
  // COUNTERS
  // ---------------------------------------------------------------------------
  always_comb begin
    cnt_inc            = '0;
    cnt_inc[CntRxPkts] = evt_i.rx_pkt;
    for (int p = 0; p < 4; p++) begin
      cnt_inc[CntRxPort0+p] = evt_i.rx_pkt && (evt_i.rx_port == KT_PORT_W'(p));
    end
    cnt_inc[CntRxStalls] = evt_i.rx_stall;
    cnt_inc[CntNotKeyed] = evt_i.not_keyed;
    cnt_inc[CntNoL4]     = evt_i.no_l4;
    cnt_inc[CntParseErr] = evt_i.parse_err;
    cnt_inc[CntLateKeep] = evt_i.late_keep;
    cnt_inc[CntLenSat]   = evt_i.len_sat;
    cnt_inc[CntHits]     = evt_i.hit;
    cnt_inc[CntNewFlows] = evt_i.new_flow;
    cnt_inc[CntEvicted]  = evt_i.evicted;
    cnt_inc[CntAged]     = evt_i.aged;
    cnt_inc[CntFlushed]  = evt_i.flushed;
    cnt_inc[CntEntLow]   = evt_i.ent_low;
    cnt_inc[CntVerdicts] = evt_i.vrd_out;
    cnt_inc[CntExports]  = evt_i.exp_out;
  end

  // Increments are registered first, which takes the event logic of the
  // other units off the carry. A count lands one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_inc_q <= '0;
    end else begin
      cnt_inc_q <= cnt_inc;
    end
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  always_comb begin
    status               = '0;
    status[StInitDone]   = init_done_i;
    status[StFlushBusy]  = flush_busy;
    status[StActiveBank] = active_q;
    status[StBank0Valid] = bank_valid_q[0];
    status[StBank1Valid] = bank_valid_q[1];
    status[StShadowBusy] = shadow_busy;
    status[StIdle]       = empty_idle;
  end

  always_comb begin
    rdata = '0;
    if (sel_id) begin
      rdata = IdValue;
    end
    if (sel_ctrl) begin
      rdata[CtrlPortModeBit]         = port_mode_q;
      rdata[CtrlKeyV6Bit]            = key_v6_q;
      rdata[CtrlEntMLsb+:2]          = ent_m_q;
      rdata[CtrlEntNLsb+:KT_ENT_N_W] = ent_n_q;
      rdata[CtrlWexpLsb+:KT_WEXP_W]  = wexp_q;
    end
    if (sel_ent_thr) begin
      rdata[KT_SAMPLE_W-1:0] = ent_thr_q;
    end
    if (sel_tscale) begin
      rdata[KT_TSCALE_W-1:0] = tscale_q;
    end
    if (sel_age_timeout) begin
      rdata = age_timeout_q;
    end
    if (sel_age_interval) begin
      rdata = age_interval_q;
    end
    if (sel_status) begin
      rdata = status;
    end
    if (sel_occupancy) begin
      rdata[KT_OCC_W-1:0] = occupancy_i;
    end
    if (sel_inflight) begin
      rdata[InflightW-1:0]        = inflight_q[0];
      rdata[InflightW+:InflightW] = inflight_q[1];
    end
    if (sel_node) begin
      rdata[NodeLeafBit]            = node_rdata_i.leaf;
      rdata[NodeFselLsb+:KT_FSEL_W] = node_rdata_i.fsel;
      rdata[KT_THR_W-1:0]           = node_rdata_i.thr;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // Bank rules
  for (genvar b = 0; b < Banks; b++) begin : g_bank_checks
    // A packet never leaves the tree in the cycle it is accepted
    `KT_ASSERT_ALWAYS(inflight_no_underflow, !(bank_dec[b] && (inflight_q[b] == '0)))
    `KT_ASSERT_ALWAYS(inflight_no_overflow, !(bank_inc[b] && !bank_dec[b] && (inflight_q[b] == '1)))
  end
  `KT_ASSERT_ALWAYS(commit_shadow_idle, !commit || (inflight_q[shadow] == '0))
  `KT_ASSERT_ALWAYS(node_write_shadow_idle, !node_we_o || (inflight_q[node_bank_o] == '0))
  `KT_ASSERT_ALWAYS(flush_not_busy, !flush_d || !flush_busy)
  `KT_ASSERT_ALWAYS(node_write_decode, node_we_o == (wr_en && sel_node))
  `KT_ASSERT(node_index_held, access |-> node_idx_q == paddr_i[KT_NODE_IDX_W+1:2])
  `KT_ASSERT(node_data_held, access && pwrite_i |-> node_wdata_q == node_of(pwdata_i))

  // A TSCALE write never meets a first beat
  `KT_ASSERT_ALWAYS(tscale_write_holds, !(access && pwrite_i && sel_tscale) || first_hold_q)
  `KT_ASSERT_ALWAYS(tscale_write_no_first_beat, !(access && pwrite_i && sel_tscale && evt_i.rx_pkt))

  `KT_COVER(commit_meets_first_beat, commit && evt_i.rx_pkt)
  `KT_COVER(node_write_refused, access && pwrite_i && sel_node && shadow_busy)
  `KT_COVER(tscale_refused_busy, access && pwrite_i && sel_tscale && tscale_locked)
  `KT_COVER(tscale_setup_meets_first_beat,
            psel_i && !penable_i && pwrite_i && sel_tscale && evt_i.rx_pkt)

endmodule
