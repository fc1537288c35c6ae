// APB4 register file of the policer: mode, class map, profiles, status and counters.
`include "kt_assert.svh"

module kt_pol_regs
  import kt_pkg::*;
  import kt_pol_pkg::*;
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

  // Configuration
  output kp_cfg_t                        cfg_o,
  output kp_class_map_t                  class_map_o,
  output kp_profile_set_t                profiles_o,
  output logic            [KP_TOL_W-1:0] max_tol_o,

  // Status and events
  input logic    init_done_i,
  input logic    step_busy_i,
  input kp_evt_t evt_i
);

  // ---------------------------------------------------------------------------
  // MAP
  // ---------------------------------------------------------------------------
  localparam int unsigned AddrW = KT_APB_ADDR_W;
  localparam int unsigned DataW = KT_APB_DATA_W;

  localparam logic [AddrW-1:0] AddrId = 12'h000;
  localparam logic [AddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [AddrW-1:0] AddrStatus = 12'h008;
  localparam logic [AddrW-1:0] AddrMaxTol = 12'h00C;

  localparam logic [5:0] ClassPage = 6'h01;  // 0x040 to 0x07C
  localparam logic [4:0] ProfPage = 5'h01;  // 0x080 to 0x0FC
  localparam logic [AddrW-1:0] CntBase = 12'h100;  // 0x100 to 0x17C

  // CTRL and STATUS bits
  localparam int unsigned CtrlPortModeBit = 0;
  localparam int unsigned CtrlKeyV6Bit = 1;
  localparam int unsigned StInitDone = 0;
  localparam int unsigned StStepBusy = 1;

  // CLASS fields
  localparam int unsigned ClassAProfLsb = 0;
  localparam int unsigned ClassAEnBit = 4;
  localparam int unsigned ClassBProfLsb = 5;
  localparam int unsigned ClassBEnBit = 9;
  localparam int unsigned ClassBPacerBit = 10;
  localparam int unsigned ClassRedDropBit = 11;

  // PROF_T fields
  localparam int unsigned ProfManLsb = 0;
  localparam int unsigned ProfExpLsb = 16;

  // Counter c has its low word at 0x100 + 8c and its high word 4 above
  localparam int unsigned CntPktsGreen = 0;
  localparam int unsigned CntBytesGreen = 3;
  localparam int unsigned CntDropRed = 6;
  localparam int unsigned CntDropPace = 7;
  localparam int unsigned CntShared = 8;
  localparam int unsigned CntUnmetered = 9;
  localparam int unsigned CntNotKeyed = 10;
  localparam int unsigned CntInStalls = 11;
  localparam int unsigned CntScrubInv = 12;
  localparam int unsigned CntTimeSteps = 13;
  localparam int unsigned CntLenSat = 14;
  localparam int unsigned CntPvdOut = 15;
  localparam int unsigned NumCounters = 16;
  localparam int unsigned CntAddW = KP_LEN_W;
  localparam int unsigned Colours = 3;

  typedef logic [NumCounters-1:0][CntAddW-1:0] cnt_add_t;

  // Profile range: 16383 * MAN * 2^EXP + TOL * 2^24 must stay below 2^56
  localparam int unsigned SpanW = KP_LEN_W + KP_MAN_W;  // 16383 * MAN
  localparam int unsigned ScaledW = SpanW + (1 << KP_EXP_W) - 1;
  localparam int unsigned HeadW = KP_RANGE_LOG2;  // bits 55:24 of the scaled span
  localparam int unsigned TopW = ScaledW - KP_T_FRAC;

  // ---------------------------------------------------------------------------
  // SIGNALS
  // ---------------------------------------------------------------------------
  logic                              access;
  logic                              wr_en;

  logic                              sel_id;
  logic                              sel_ctrl;
  logic                              sel_status;
  logic                              sel_max_tol;
  logic                              sel_class;
  logic                              sel_prof_t;
  logic                              sel_prof_tol;
  logic                              mapped;
  logic                              read_only;
  logic            [ KT_CLASS_W-1:0] class_idx;
  logic            [  KP_PROF_W-1:0] prof_idx;

  logic                              port_mode_q;
  logic                              key_v6_q;
  kp_class_map_t                     class_q;
  kp_profile_set_t                   prof_q;

  logic            [   KP_MAN_W-1:0] shadow_man_q     [  KP_PROFILES];
  logic            [   KP_EXP_W-1:0] shadow_exp_q     [  KP_PROFILES];
  logic            [   KP_TOL_W-1:0] room_q           [  KP_PROFILES];
  logic            [KP_PROFILES-1:0] over_q;

  logic                              span_valid_q;
  logic            [  KP_PROF_W-1:0] span_idx_q;
  logic            [   KP_MAN_W-1:0] span_man_q;
  logic            [   KP_EXP_W-1:0] span_exp_q;
  logic            [   KP_MAN_W-1:0] wr_man;
  logic            [   KP_LEN_W-1:0] span_low_q;
  logic                              span_borrow_q;
  logic            [   KP_MAN_W-1:0] span_high;
  logic            [      SpanW-1:0] span;
  logic            [       TopW-1:0] scaled;
  logic            [      HeadW-1:0] head;
  logic            [      HeadW-1:0] room_full;
  logic            [   KP_TOL_W-1:0] room_d;
  logic                              over_d;
  logic                              room_new_valid_q;
  logic            [  KP_PROF_W-1:0] room_new_idx_q;
  logic            [   KP_TOL_W-1:0] room_new_q;
  logic                              over_new_q;
  logic                              room_hit;

  logic            [   KP_TOL_W-1:0] wr_tol;
  logic                              range_err;
  logic                              commit;
  logic                              commit_q;
  logic            [  KP_PROF_W-1:0] commit_idx_q;
  kp_profile_t                       commit_prof_q;

  logic            [   KP_TOL_W-1:0] max_pairs_q      [KP_PROFILES/2];
  logic            [   KP_TOL_W-1:0] max_quads_q      [KP_PROFILES/4];
  logic            [   KP_TOL_W-1:0] max_halves_q     [KP_PROFILES/8];
  logic            [   KP_TOL_W-1:0] max_tol_q;

  kp_evt_t                           evt_q;
  cnt_add_t                          cnt_add;
  cnt_add_t                          cnt_add_q;

  logic            [      DataW-1:0] rdata;

  // ---------------------------------------------------------------------------
  // APB ACCESS
  // ---------------------------------------------------------------------------
  kt_apb_completer #(
      .NumCounters(NumCounters),
      .CntAddW    (CntAddW),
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
    .refuse_i    (pwrite_i && sel_prof_tol && range_err),
    .rdata_i     (rdata),
    .access_o    (access),
    .wr_en_o     (wr_en),
    .rd_en_o     (),
    .cnt_add_i   (cnt_add_q)
  );

  // ADDRESS DECODE
  assign class_idx = paddr_i[KT_CLASS_W+1:2];
  assign prof_idx  = paddr_i[KP_PROF_W+2:3];

  always_comb begin
    sel_id = (paddr_i == AddrId);
    sel_ctrl = (paddr_i == AddrCtrl);
    sel_status = (paddr_i == AddrStatus);
    sel_max_tol = (paddr_i == AddrMaxTol);
    sel_class = (paddr_i[11:6] == ClassPage) && (paddr_i[1:0] == 2'b00);
    sel_prof_t = (paddr_i[11:7] == ProfPage) && (paddr_i[2:0] == 3'b000);
    sel_prof_tol = (paddr_i[11:7] == ProfPage) && (paddr_i[2:0] == 3'b100);

    mapped = sel_id || sel_ctrl || sel_status || sel_max_tol || sel_class || sel_prof_t
        || sel_prof_tol;
    read_only = sel_id || sel_status || sel_max_tol;
  end

  // WRITE CHECKS
  // The range check of a PROF_TOL write compares the written tolerance with
  // the room left by the shadow byte time, computed when PROF_T was written,
  // so the access cycle holds a 16:1 select and a 30-bit compare only. The
  // room of the latest PROF_T write is taken from its own register until it
  // is copied into its profile's slot.
  assign wr_tol = pwdata_i[KP_TOL_W-1:0];
  assign room_hit = room_new_valid_q && (room_new_idx_q == prof_idx);
  assign range_err = room_hit ? (over_new_q || (wr_tol > room_new_q))
                              : (over_q[prof_idx] || (wr_tol > room_q[prof_idx]));

  assign commit = wr_en && sel_prof_tol;

  // ---------------------------------------------------------------------------
  // MODE AND CLASS MAP
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_mode_q <= 1'b0;
      key_v6_q    <= 1'b0;
      class_q     <= '0;
    end else if (wr_en) begin
      if (sel_ctrl) begin
        port_mode_q <= pwdata_i[CtrlPortModeBit];
        key_v6_q    <= pwdata_i[CtrlKeyV6Bit];
      end
      if (sel_class) begin
        class_q[class_idx].a_prof   <= pwdata_i[ClassAProfLsb+:KP_PROF_W];
        class_q[class_idx].a_en     <= pwdata_i[ClassAEnBit];
        class_q[class_idx].b_prof   <= pwdata_i[ClassBProfLsb+:KP_PROF_W];
        class_q[class_idx].b_en     <= pwdata_i[ClassBEnBit];
        class_q[class_idx].b_pacer  <= pwdata_i[ClassBPacerBit];
        class_q[class_idx].red_drop <= pwdata_i[ClassRedDropBit];
      end
    end
  end

  always_comb begin
    cfg_o           = '0;
    cfg_o.port_mode = port_mode_q;
    cfg_o.key_v6    = key_v6_q;
  end

  assign class_map_o = class_q;

  // ---------------------------------------------------------------------------
  // PROFILES
  // ---------------------------------------------------------------------------
  // PROF_T WRITE
  // The written byte time is registered as it comes, with the low half of
  // its span, and the shadow and its room are written in the next cycle. A
  // PROF_TOL access can start no earlier than the cycle after that, because
  // APB puts a setup phase between any two access phases.
  assign wr_man = pwdata_i[ProfManLsb+:KP_MAN_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span_valid_q  <= 1'b0;
      span_idx_q    <= '0;
      span_man_q    <= '0;
      span_exp_q    <= '0;
      span_low_q    <= '0;
      span_borrow_q <= 1'b0;
    end else begin
      span_valid_q  <= wr_en && sel_prof_t;
      span_idx_q    <= prof_idx;
      span_man_q    <= wr_man;
      span_exp_q    <= pwdata_i[ProfExpLsb+:KP_EXP_W];
      span_low_q    <= KP_LEN_W'(0) - wr_man[KP_LEN_W-1:0];
      span_borrow_q <= (wr_man[KP_LEN_W-1:0] != '0);
    end
  end

  // SHADOW AND COMMIT
  // A commit is registered with its profile and written a cycle later, and
  // profiles_o shows it from the edge that ends the access, as if written
  // there. The write enable of 16 profiles would otherwise hang on the range
  // check at the end of the access cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q      <= 1'b0;
      commit_idx_q  <= '0;
      commit_prof_q <= '0;
    end else begin
      commit_q          <= commit;
      commit_idx_q      <= prof_idx;
      commit_prof_q.man <= shadow_man_q[prof_idx];
      commit_prof_q.exp <= shadow_exp_q[prof_idx];
      commit_prof_q.tol <= wr_tol;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prof_q <= '0;
      for (int p = 0; p < KP_PROFILES; p++) begin
        shadow_man_q[p] <= '0;
        shadow_exp_q[p] <= '0;
      end
    end else begin
      if (span_valid_q) begin
        shadow_man_q[span_idx_q] <= span_man_q;
        shadow_exp_q[span_idx_q] <= span_exp_q;
      end
      if (commit_q) begin
        prof_q[commit_idx_q] <= commit_prof_q;
      end
    end
  end

  always_comb begin
    profiles_o = prof_q;
    if (commit_q) begin
      profiles_o[commit_idx_q] = commit_prof_q;
    end
  end

  // ROOM OF THE SHADOW
  // The pair fits when head + TOL < 2^32, with head the scaled span's bits
  // 55:24, because the bits below 24 cannot carry into bit 56.
  //
  // The span (16383 * MAN) is split at bit 14 so that no borrow chain runs
  // across all 30 bits in one cycle. The access cycle negates the low
  // mantissa and keeps its borrow, which fits behind the port delay, and the
  // high half is a 16-bit difference here.
  assign span_high = span_man_q - KP_MAN_W'(span_man_q[KP_MAN_W-1:KP_LEN_W])
      - KP_MAN_W'(span_borrow_q);
  assign span = {span_high, span_low_q};

  always_comb begin
    scaled    = TopW'((ScaledW'(span) << span_exp_q) >> KP_T_FRAC);
    over_d    = (scaled[TopW-1:HeadW] != '0);
    head      = scaled[HeadW-1:0];
    room_full = ~head;
    room_d    = (room_full[HeadW-1:KP_TOL_W] != '0) ? '1 : room_full[KP_TOL_W-1:0];
  end

  // The room is registered once and copied into its profile's slot a cycle
  // later, which keeps the 16 slots' load off the shift and compare.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_new_valid_q <= 1'b0;
      room_new_idx_q   <= '0;
      room_new_q       <= '1;
      over_new_q       <= 1'b0;
    end else begin
      room_new_valid_q <= span_valid_q;
      room_new_idx_q   <= span_idx_q;
      room_new_q       <= room_d;
      over_new_q       <= over_d;
    end
  end

  // A zero byte time leaves room for every tolerance, so reset leaves room all ones
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      over_q <= '0;
      for (int p = 0; p < KP_PROFILES; p++) begin
        room_q[p] <= '1;
      end
    end else if (room_new_valid_q) begin
      over_q[room_new_idx_q] <= over_new_q;
      room_q[room_new_idx_q] <= room_new_q;
    end
  end

  // LARGEST TOLERANCE
  // A compare tree of four register stages behind the written profiles, so
  // MAX_TOL follows a commit five cycles after its edge.
  function automatic logic [KP_TOL_W-1:0] larger(input logic [KP_TOL_W-1:0] a,
                                                 input logic [KP_TOL_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < KP_PROFILES / 2; i++) begin
        max_pairs_q[i] <= '0;
      end
      for (int i = 0; i < KP_PROFILES / 4; i++) begin
        max_quads_q[i] <= '0;
      end
      for (int i = 0; i < KP_PROFILES / 8; i++) begin
        max_halves_q[i] <= '0;
      end
      max_tol_q <= '0;
    end else begin
      for (int i = 0; i < KP_PROFILES / 2; i++) begin
        max_pairs_q[i] <= larger(prof_q[2*i].tol, prof_q[2*i+1].tol);
      end
      for (int i = 0; i < KP_PROFILES / 4; i++) begin
        max_quads_q[i] <= larger(max_pairs_q[2*i], max_pairs_q[2*i+1]);
      end
      for (int i = 0; i < KP_PROFILES / 8; i++) begin
        max_halves_q[i] <= larger(max_quads_q[2*i], max_quads_q[2*i+1]);
      end
      max_tol_q <= larger(max_halves_q[0], max_halves_q[1]);
    end
  end

  assign max_tol_o = max_tol_q;

  // ---------------------------------------------------------------------------
  // STATUS AND COUNTERS
  // ---------------------------------------------------------------------------
  // Events are registered before they are counted. The status bits are read
  // as they come, because STATUS must change in the same cycle as the readies
  // that it describes, and both come straight from registers of the pipe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_i;
    end
  end

  always_comb begin
    cnt_add = '0;
    for (int k = 0; k < Colours; k++) begin
      if (evt_q.pvd_out && (evt_q.colour == kp_colour_e'(k))) begin
        cnt_add[CntPktsGreen+k]  = CntAddW'(1);
        cnt_add[CntBytesGreen+k] = evt_q.len;
      end
    end
    cnt_add[CntDropRed]   = CntAddW'(evt_q.drop_red);
    cnt_add[CntDropPace]  = CntAddW'(evt_q.drop_pace);
    cnt_add[CntShared]    = CntAddW'(evt_q.shared);
    cnt_add[CntUnmetered] = CntAddW'(evt_q.unmetered);
    cnt_add[CntNotKeyed]  = CntAddW'(evt_q.not_keyed);
    cnt_add[CntInStalls]  = CntAddW'(evt_q.in_stall);
    // One flag for the way and one for the shared pair, so a visit can add two
    cnt_add[CntScrubInv]  = CntAddW'(evt_q.scrub_inv[0]) + CntAddW'(evt_q.scrub_inv[1]);
    cnt_add[CntTimeSteps] = CntAddW'(evt_q.time_step);
    cnt_add[CntLenSat]    = CntAddW'(evt_q.len_sat);
    cnt_add[CntPvdOut]    = CntAddW'(evt_q.pvd_out);
  end

  // The amounts are registered as well, which keeps the colour decode and the
  // byte select off the counters' add. An event lands three cycles after its
  // cycle. Bits that are always zero leave no flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_add_q <= '0;
    end else begin
      cnt_add_q <= cnt_add;
    end
  end

  // ---------------------------------------------------------------------------
  // READ DATA
  // ---------------------------------------------------------------------------
  always_comb begin
    rdata = '0;
    if (sel_id) begin
      rdata = DataW'(KP_ID_VALUE);
    end
    if (sel_ctrl) begin
      rdata[CtrlPortModeBit] = port_mode_q;
      rdata[CtrlKeyV6Bit]    = key_v6_q;
    end
    if (sel_status) begin
      rdata[StInitDone] = init_done_i;
      rdata[StStepBusy] = step_busy_i;
    end
    if (sel_max_tol) begin
      rdata[KP_TOL_W-1:0] = max_tol_o;
    end
    if (sel_class) begin
      rdata[ClassAProfLsb+:KP_PROF_W] = class_q[class_idx].a_prof;
      rdata[ClassAEnBit]              = class_q[class_idx].a_en;
      rdata[ClassBProfLsb+:KP_PROF_W] = class_q[class_idx].b_prof;
      rdata[ClassBEnBit]              = class_q[class_idx].b_en;
      rdata[ClassBPacerBit]           = class_q[class_idx].b_pacer;
      rdata[ClassRedDropBit]          = class_q[class_idx].red_drop;
    end
    if (sel_prof_t) begin
      rdata[ProfManLsb+:KP_MAN_W] = prof_q[prof_idx].man;
      rdata[ProfExpLsb+:KP_EXP_W] = prof_q[prof_idx].exp;
    end
    if (sel_prof_tol) begin
      rdata[KP_TOL_W-1:0] = prof_q[prof_idx].tol;
    end
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  // The room of a shadow is settled before any PROF_TOL access can read it
  `KT_ASSERT_ALWAYS(room_ready, !(span_valid_q && access && sel_prof_tol))

  // A committed profile never leaves the range
  `KT_ASSERT_ALWAYS(commit_in_range, !commit || !range_err)

  // No access can read the profiles or shadows before a delayed write lands
  `KT_ASSERT_ALWAYS(commit_settled, !(commit_q && access))

  `KT_COVER(prof_tol_refused, access && pwrite_i && sel_prof_tol && range_err)
  `KT_COVER(prof_tol_over, access && pwrite_i && sel_prof_tol && over_q[prof_idx])

endmodule
