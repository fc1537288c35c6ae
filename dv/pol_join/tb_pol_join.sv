// Unit testbench of the policer's join: pass-through, records and admission.
module tb_pol_join;
  import kt_pkg::*;
  import kt_pol_pkg::*;
  import kt_parser_ref_pkg::*;
  import kt_parser_tb_pkg::*;
  import kt_pol_join_ref_pkg::*;

  localparam int unsigned PushLatency = 5;  // last beat accepted to record pushed
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned SliceDepth = 2;
  localparam int unsigned VerdictDelay = 35;  // kt_top's verdict after the first beat

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;
  logic    [KT_TIME_NS_W-1:0] time_ns;
  kp_cfg_t                    cfg;
  logic                       hold_first;
  logic                       init_done;
  logic    [   KT_DATA_W-1:0] s_tdata;
  logic    [   KT_KEEP_W-1:0] s_tkeep;
  logic    [   KT_USER_W-1:0] s_tuser;
  logic                       s_tlast;
  logic                       s_tvalid;
  logic                       s_tready;
  logic    [   KT_DATA_W-1:0] m_tdata;
  logic    [   KT_KEEP_W-1:0] m_tkeep;
  logic    [   KT_USER_W-1:0] m_tuser;
  logic                       m_tlast;
  logic                       m_tvalid;
  logic                       m_tready;
  logic                       rec_valid;
  kp_rec_t                    rec;
  logic                       rec_pop;
  logic                       pop_enable;
  logic                       oldest_valid;
  logic    [    KP_TAT_W-1:0] oldest_now;
  logic                       empty;
  kp_evt_t                    evt;

  kt_pol_join u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .time_ns_i     (time_ns),
    .cfg_i         (cfg),
    .hold_first_i  (hold_first),
    .init_done_i   (init_done),
    .s_pkt_tdata_i (s_tdata),
    .s_pkt_tkeep_i (s_tkeep),
    .s_pkt_tuser_i (s_tuser),
    .s_pkt_tlast_i (s_tlast),
    .s_pkt_tvalid_i(s_tvalid),
    .s_pkt_tready_o(s_tready),
    .m_pkt_tdata_o (m_tdata),
    .m_pkt_tkeep_o (m_tkeep),
    .m_pkt_tuser_o (m_tuser),
    .m_pkt_tlast_o (m_tlast),
    .m_pkt_tvalid_o(m_tvalid),
    .m_pkt_tready_i(m_tready),
    .rec_valid_o   (rec_valid),
    .rec_o         (rec),
    .rec_pop_i     (rec_pop),
    .oldest_valid_o(oldest_valid),
    .oldest_now_o  (oldest_now),
    .empty_o       (empty),
    .evt_o         (evt)
  );

  // The rate unit takes only a valid head
  assign rec_pop = rec_valid && pop_enable;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // TESTBENCH STATE
  // ---------------------------------------------------------------------------
  report_t report;
  traffic_t traffic;
  rng_t rng_bus;
  ref_parser_t ref_parser;
  longint unsigned cycle;

  // Knobs, in percent, and modes
  int unsigned gap_pct;
  int unsigned sink_pct;
  int unsigned pop_pct;
  int unsigned cfg_pct;
  int unsigned hold_pct;
  int unsigned pop_delay;  // cycles from first beat to earliest pop
  bit pop_stop;

  // Source
  frame_t frame_q[$];
  frame_t cur_frame;
  rec_ref_t cur_rec;
  int unsigned beat_idx;
  bit mid;
  int unsigned since_reset;
  bit in_reset;

  // Expectations
  rec_ref_t open_q[$];  // accepted, record not popped
  longint unsigned last_q[$];  // last-beat cycles, push order
  passthrough_t pass_check;

  // Totals
  int unsigned records_done;
  int unsigned frames_started;
  int unsigned latency_max;
  int unsigned exp_len_sat;
  int unsigned exp_stall, obs_stall;
  int unsigned stall_cycles;  // valid and not ready, whatever init_done
  int unsigned seen_full, seen_hold, seen_key_first;

  // ---------------------------------------------------------------------------
  // CYCLE CHECKS AND DRIVE
  // ---------------------------------------------------------------------------
  // A run takes about 44,000 cycles. A design that stops taking beats would
  // leave the drive loops waiting, so the run fails at ten times that.
  localparam int unsigned WatchdogCycles = 440_000;

  always @(posedge clk) begin
    if (cycle >= WatchdogCycles) $fatal(1, "cycle watchdog: no end after %0d cycles", cycle);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      // From the second edge in reset, because flops start unknown until an
      // edge when the simulation begins in reset
      if (in_reset) begin
        if (s_tready !== 1'b0) report.fail("s_pkt_tready high in reset");
        if (m_tvalid !== 1'b0) report.fail("m_pkt_tvalid high in reset");
        if (rec_valid !== 1'b0) report.fail("record valid in reset");
      end
      forget_unpushed();
      cur_frame = null;
      cur_rec = null;
      mid = 0;
      since_reset = 0;
      open_q.delete();
      last_q.delete();
      pass_check.clear();
      s_tvalid   <= 1'b0;
      m_tready   <= 1'b0;
      pop_enable <= 1'b0;
    end else begin
      step();
    end
    in_reset = !rst_n;
    time_ns <= time_ns + 64'(rng_bus.range(
        1, 3
    )) + (rng_bus.chance(
        1
    ) ? 64'(rng_bus.below(
        5000
    )) : 64'd0);
    if (rng_bus.chance(cfg_pct)) cfg <= kp_cfg_t'(2'(rng_bus.next()));
    hold_first <= rng_bus.chance(hold_pct);
  end

  task automatic step();
    bit accept, first_accept, ref_ready;
    int unsigned  occupancy;
    kp_evt_t      own;
    source_beat_t next;

    since_reset++;
    accept = s_tvalid && s_tready;
    first_accept = accept && !mid;

    // Admission: two-entry slice, first beats only below the queue depth
    occupancy = pass_check.beat_q.size();
    ref_ready = (occupancy < SliceDepth) && (mid || (open_q.size() < KP_REC_DEPTH && !hold_first));
    if (since_reset > 1 && s_tready !== ref_ready) begin
      report.fail($sformatf(
                  "s_pkt_tready %0b, expected %0b (queued %0d, slice %0d, hold %0b)",
                  s_tready,
                  ref_ready,
                  open_q.size(),
                  occupancy,
                  hold_first
                  ));
    end else if (s_tready && !ref_ready) begin
      report.fail("s_pkt_tready high right after reset without room");
    end
    if (s_tvalid && !mid && open_q.size() >= KP_REC_DEPTH) seen_full++;
    if (s_tvalid && !mid && hold_first) seen_hold++;
    if (s_tvalid && !s_tready) stall_cycles++;

    // Oldest frame and drain state, as left by the previous edge
    if (oldest_valid !== (open_q.size() != 0)) report.fail("oldest_valid wrong");
    else if (oldest_valid && oldest_now !== open_q[0].rec.now) begin
      report.fail($sformatf("oldest_now %0h, expected %0h", oldest_now, open_q[0].rec.now));
    end
    if (empty !== (open_q.size() == 0)) report.fail("empty wrong");

    // Events
    own = evt;
    if (own.in_stall !== (s_tvalid && !s_tready && init_done)) report.fail("evt in_stall wrong");
    exp_stall += s_tvalid && !s_tready && init_done;
    obs_stall += own.in_stall;
    own.in_stall = 0;
    if (own !== '0) report.fail($sformatf("events outside the join's fields: %h", own));

    // Accepted beat
    if (accept) begin
      if (cur_frame == null) begin
        report.fail("beat accepted with nothing offered");
      end else begin
        if (first_accept) begin
          string problem;
          cur_rec = expect_record(cur_frame, ref_parser, cfg, time_ns, problem);
          if (problem != "") report.fail({cur_frame.name, ": ", problem});
          cur_rec.first_cycle = cycle;
          open_q.push_back(cur_rec);
          exp_len_sat += cur_rec.rec.len_sat;
          frames_started++;
        end
        pass_check.beat_q.push_back({s_tuser, s_tlast, s_tkeep, s_tdata});
        beat_idx++;
        mid = !s_tlast;
        if (s_tlast) begin
          cur_rec.closed = 1;
          cur_rec.last_cycle = cycle;
          last_q.push_back(cycle);
          cur_frame = null;
        end
      end
    end

    // Packet stream out
    pass_check.sample(report, {m_tuser, m_tlast, m_tkeep, m_tdata}, m_tvalid, m_tready);

    // Record push, for its latency only
    if (u_dut.rec_push) begin
      if (last_q.size() == 0) report.fail("record pushed before its last beat");
      else begin
        int unsigned latency;
        latency = int'(cycle - last_q.pop_front());
        if (latency > latency_max) latency_max = latency;
        if (latency > PushLatency) begin
          report.fail($sformatf("record pushed %0d cycles after its last beat", latency));
        end
      end
    end
    if (u_dut.key_valid) seen_key_first++;

    // Record taken by the rate unit
    if (rec_pop) begin
      if (open_q.size() == 0) report.fail("record popped for no frame");
      else begin
        rec_ref_t want;
        want = open_q.pop_front();
        if (!want.closed) report.fail({want.name, ": record out before its last beat"});
        check_record(want);
        records_done++;
      end
    end

    // Next source beat, held until accepted
    if (!s_tvalid || accept) begin
      next = next_source_beat(frame_q, cur_frame, beat_idx, s_tuser, gap_pct, rng_bus);
      {s_tvalid, s_tuser, s_tlast, s_tkeep, s_tdata} <= next;
    end

    m_tready <= rng_bus.chance(sink_pct);
    pop_enable <= !pop_stop && rng_bus.chance(
        pop_pct
    ) && open_q.size() != 0 && (open_q[0].first_cycle + pop_delay <= cycle + 1);
  endtask

  // Records lost in a reset raise no event. The frames not yet pushed are the
  // open ones at the back of the queue.
  function automatic void forget_unpushed();
    int unsigned unpushed;
    unpushed = last_q.size() + (mid ? 1 : 0);
    for (int unsigned i = open_q.size() - unpushed; i < open_q.size(); i++) begin
      exp_len_sat -= open_q[i].rec.len_sat;
    end
    last_q.delete();
    mid = 0;
  endfunction

  function automatic void check_record(rec_ref_t want);
    string where;
    where = $sformatf("record %0d (%s)", records_done, want.name);
    if (rec.keyed !== want.rec.keyed) report.fail({where, ": keyed wrong"});
    if (want.rec.keyed && rec.set !== want.rec.set)
      report.fail($sformatf("%s: set %0h, expected %0h", where, rec.set, want.rec.set));
    if (want.rec.keyed && rec.tag !== want.rec.tag)
      report.fail($sformatf("%s: tag %0h, expected %0h", where, rec.tag, want.rec.tag));
    if (rec.len !== want.rec.len)
      report.fail($sformatf("%s: length %0d, expected %0d", where, rec.len, want.rec.len));
    if (rec.len_sat !== want.rec.len_sat) report.fail({where, ": len_sat wrong"});
    if (rec.now !== want.rec.now)
      report.fail($sformatf("%s: now %0h, expected %0h", where, rec.now, want.rec.now));
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCE HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_drained(string phase);
    int unsigned waited;
    waited = 0;
    while ((frame_q.size() != 0 || cur_frame != null || open_q.size() != 0
            || pass_check.beat_q.size() != 0)
           && waited < TimeoutCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TimeoutCycles) begin
      report.fail($sformatf(
                  "%s: traffic did not drain (frames %0d, records %0d, beats %0d)",
                  phase,
                  frame_q.size(),
                  open_q.size(),
                  pass_check.beat_q.size()
                  ));
    end
    repeat (10) @(posedge clk);
    if (obs_stall != exp_stall)
      report.fail($sformatf("%s: in_stall %0d, expected %0d", phase, obs_stall, exp_stall));
    $display("%s: %0d records, %0d beats, %0d stall cycles, latency max %0d, %0d errors so far",
             phase, records_done, pass_check.beats_done, stall_cycles, latency_max,
             report.errors);
  endtask

  function automatic void clear_totals();
    {exp_len_sat, exp_stall, obs_stall, stall_cycles} = '0;
  endfunction

  task automatic set_knobs(int unsigned gap, int unsigned sink, int unsigned pop,
                           int unsigned cfg_change, int unsigned hold = 0, int unsigned delay = 0);
    gap_pct   = gap;
    sink_pct  = sink;
    pop_pct   = pop;
    cfg_pct   = cfg_change;
    hold_pct  = hold;
    pop_delay = delay;
  endtask

  task automatic send(frame_t frame);
    frame_q.push_back(frame);
    while (frame_q.size() > 8) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // FRAMES
  // ---------------------------------------------------------------------------
  // Raw bytes, one beat or more
  function automatic frame_t raw_frame(string name, int unsigned bytes);
    frame_t  frame;
    byte_q_t content;
    for (int unsigned i = 0; i < bytes; i++) content.push_back(8'(rng_bus.next()));
    frame = new();
    frame.name = name;
    frame.load(content, KT_USER_W'(rng_bus.next()), rng_bus);
    return frame;
  endfunction

  // A frame of this many bytes (64 or more) with headers the parser keys
  function automatic frame_t tcp_frame(string name, int unsigned bytes);
    pkt_spec_t   spec;
    int unsigned headers;
    spec = traffic.tcp4(0);
    if (rng_bus.chance(40)) spec = traffic.l4_6(8'd17, 0);
    headers = (spec.body == 6) ? 62 : 54;
    if (bytes < headers) $fatal(1, "tcp_frame: %0d bytes is below the headers", bytes);
    spec.payload = bytes - headers;
    spec.pad_to  = 0;
    return traffic.make(name, spec, KT_USER_W'(rng_bus.next()));
  endfunction

  // The last beat keeps a pattern other than lanes 0 to n-1
  function automatic frame_t keep_fault(frame_t frame);
    int unsigned last;
    last = frame.keep.size() - 1;
    case (rng_bus.below(
        4
    ))
      0: frame.keep[last] = '0;
      1: frame.keep[last] = frame.keep[last] & ~(KT_KEEP_W'(1) << rng_bus.below(KT_KEEP_W));
      2: frame.keep[last] = frame.keep[last] << rng_bus.range(1, 8);
      default: frame.keep[last] = KT_KEEP_W'(rng_bus.next());
    endcase
    frame.name = {frame.name, " keep fault"};
    return frame;
  endfunction

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic do_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic directed_frames();
    for (int unsigned mode = 0; mode < 4; mode++) begin
      @(negedge clk);
      cfg = kp_cfg_t'(2'(mode));
      wait_idle();
      traffic.port_mode = cfg.port_mode;
      traffic.key_v6 = cfg.key_v6;
      traffic.directed(KT_USER_W'(mode + 1));
      while (traffic.out.size() != 0) send(traffic.out.pop_front());
      wait_drained($sformatf("directed mode %0d", mode));
    end
  endtask

  // Wait until no frame is offered, so a mode change meets the next frame
  task automatic wait_idle();
    while (frame_q.size() != 0 || cur_frame != null) @(posedge clk);
  endtask

  task automatic random_frames(int unsigned count, string phase);
    for (int unsigned n = 0; n < count; n++) begin
      frame_t frame;
      frame = traffic.random_frame(phase);
      if (rng_bus.chance(5)) frame = raw_frame({phase, " short"}, rng_bus.range(1, 32));
      if (rng_bus.chance(5)) frame = keep_fault(frame);
      send(frame);
    end
  endtask

  initial begin
    longint unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_pol_join: seed %0d", seed);
    report = new();
    traffic = new(seed, report);
    rng_bus = new(seed ^ 64'h5A5A_0F0F);
    ref_parser = new();
    pass_check = new();
    cycle = 0;
    in_reset = 0;
    pop_stop = 0;
    clear_totals();
    {records_done, frames_started, latency_max} = '0;
    {seen_full, seen_hold, seen_key_first} = '0;
    set_knobs(20, 80, 70, 0);
    // Start just below a 2^40 ns boundary, so the TAT time wraps in the test
    time_ns = {24'(rng_bus.next()), 40'hFF_FFFF_0000};
    cfg = '0;
    hold_first = 1'b0;
    init_done = 1'b1;
    s_tvalid = 1'b0;
    m_tready = 1'b0;
    pop_enable = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Directed parser cases under each key and port mode
    directed_frames();

    // Line rate behind kt_top: two-beat frames back to back, verdicts 35 cycles on
    clear_totals();
    set_knobs(0, 100, 100, 0, 0, VerdictDelay);
    for (int unsigned n = 0; n < 400; n++) send(tcp_frame("line rate", 64));
    wait_drained("line rate 64-byte");
    if (stall_cycles != 0) report.fail("line rate 64-byte: s_pkt stalled");

    // One-beat frames every cycle, records taken at once
    clear_totals();
    set_knobs(0, 100, 100, 0, 0, 0);
    for (int unsigned n = 0; n < 300; n++) send(raw_frame("one beat", rng_bus.range(1, 32)));
    wait_drained("one-beat frames");
    if (stall_cycles != 0) report.fail("one-beat frames: s_pkt stalled");

    // Queue full: no record taken, then taken again
    clear_totals();
    set_knobs(0, 100, 100, 0);
    pop_stop = 1;
    for (int unsigned n = 0; n < 40; n++) send(tcp_frame("starved", rng_bus.range(64, 200)));
    repeat (2000) @(posedge clk);
    if (open_q.size() != KP_REC_DEPTH) begin
      report.fail($sformatf("starved: %0d records queued, expected %0d", open_q.size(), KP_REC_DEPTH
                  ));
    end
    pop_stop = 0;
    wait_drained("rec_pop starvation");

    // Jumbo frames and length saturation
    clear_totals();
    set_knobs(10, 70, 60, 0);
    send(tcp_frame("jumbo 9000", 9000));
    send(tcp_frame("jumbo 16383", 16383));
    send(tcp_frame("jumbo 16384", 16384));
    send(tcp_frame("jumbo 16385", 16385));
    send(tcp_frame("jumbo 16352", 16352));
    send(raw_frame("raw 16416", 16416));
    send(tcp_frame("jumbo 20000", 20000));
    send(keep_fault(tcp_frame("jumbo 16400", 16400)));
    send(keep_fault(tcp_frame("jumbo 16383", 16383)));
    for (int unsigned n = 0; n < 6; n++) send(tcp_frame("jumbo", rng_bus.range(1500, 20000)));
    wait_drained("jumbo frames");
    if (exp_len_sat < 6) report.fail("jumbo frames: too few saturated lengths");

    // Keep faults on the last beat
    clear_totals();
    set_knobs(20, 60, 60, 5);
    for (int unsigned n = 0; n < 200; n++) begin
      send(keep_fault(
           rng_bus.chance(
               50
           ) ? tcp_frame(
               "fault", rng_bus.range(64, 400)
           ) : raw_frame(
               "fault raw", rng_bus.range(1, 200))
           ));
    end
    wait_drained("keep faults");

    // Hold of first beats
    clear_totals();
    set_knobs(10, 80, 70, 0, 40);
    random_frames(600, "hold_first");
    wait_drained("hold_first");
    set_knobs(10, 80, 70, 0, 0);
    if (seen_hold == 0) report.fail("hold_first never met a first beat");

    // Random traffic with backpressure and mode changes, sweep not done
    clear_totals();
    init_done = 1'b0;
    set_knobs(15, 50, 40, 3, 5);
    random_frames(800, "random, before init");
    wait_drained("random, before init");
    init_done = 1'b1;
    clear_totals();
    set_knobs(5, 90, 30, 3, 2);
    random_frames(1500, "random");
    wait_drained("random");

    // Reset in mid-traffic
    for (int unsigned r = 0; r < 3; r++) begin
      clear_totals();
      set_knobs(5, 70, 50, 3, 0, 0);
      fork
        random_frames(300, "reset");
        begin
          repeat (rng_bus.range(100, 900)) @(posedge clk);
          do_reset(rng_bus.range(1, 4));
        end
      join
      wait_drained($sformatf("after reset %0d", r));
    end
    clear_totals();
    random_frames(400, "after resets");
    wait_drained("after resets");

    $display("tb_pol_join: %0d frames, %0d records and %0d beats checked", frames_started,
             records_done, pass_check.beats_done);
    $display("tb_pol_join: record latency max %0d, full queue met %0d, key before length %0d",
             latency_max, seen_full, seen_key_first);
    if (seen_full == 0) report.fail("the record queue never filled");
    if (seen_key_first == 0) report.fail("no key waited for its length");
    if (records_done == 0) report.fail("no records checked");
    $display("tb_pol_join: %0d cycles", cycle);
    if (report.errors == 0) $display("tb_pol_join: PASSED");
    else $display("tb_pol_join: FAILED with %0d errors", report.errors);
    $finish;
  end

endmodule
