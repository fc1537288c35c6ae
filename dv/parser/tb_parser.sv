// Unit testbench of the receive parser and the metadata FIFO.
module tb_parser #(
    parameter bit FullKey = 1'b0  // the ACL's parser, checked on its full key
);
  import kt_pkg::*;
  import kt_parser_ref_pkg::*;
  import kt_parser_tb_pkg::*;

  localparam int unsigned MetaLevelW = $clog2(KT_META_DEPTH + 1);
  localparam int unsigned PushLatency = 5;  // close beat accepted to record pushed
  localparam int unsigned TimeoutCycles = 20000;

  // ---------------------------------------------------------------------------
  // DESIGN
  // ---------------------------------------------------------------------------
  logic                        clk;
  logic                        rst_n;
  logic     [KT_TIME_NS_W-1:0] time_ns;
  kt_cfg_t                     cfg;
  logic                        enable;
  logic     [   KT_DATA_W-1:0] s_tdata;
  logic     [   KT_KEEP_W-1:0] s_tkeep;
  logic     [   KT_USER_W-1:0] s_tuser;
  logic                        s_tlast;
  logic                        s_tvalid;
  logic                        s_tready;
  logic     [   KT_DATA_W-1:0] m_tdata;
  logic     [   KT_KEEP_W-1:0] m_tkeep;
  logic     [   KT_USER_W-1:0] m_tuser;
  logic                        m_tlast;
  logic                        m_tvalid;
  logic                        m_tready;
  logic     [  MetaLevelW-1:0] meta_level;
  logic                        meta_push;
  kt_meta_t                    meta_in;
  logic                        meta_valid;
  kt_meta_t                    meta_head;
  logic                        meta_pop;
  logic                        pop_enable;
  logic                        busy;
  kt_evt_t                     evt;
  kt_full_key_t                key_full;
  kt_frame_kind_e              key_kind;

  kt_rx_parser #(
      .FullKey(FullKey)
  ) u_parser (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .time_ns_i      (time_ns),
      .cfg_i          (cfg),
      .enable_i       (enable),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tready_o(s_tready),
      .m_pkt_tdata_o  (m_tdata),
      .m_pkt_tkeep_o  (m_tkeep),
      .m_pkt_tuser_o  (m_tuser),
      .m_pkt_tlast_o  (m_tlast),
      .m_pkt_tvalid_o (m_tvalid),
      .m_pkt_tready_i (m_tready),
      .meta_level_i   (meta_level),
      .meta_push_o    (meta_push),
      .meta_o         (meta_in),
      .meta_set_o     (),
      .key_full_o     (key_full),
      .key_kind_o     (key_kind),
      .busy_o         (busy),
      .evt_o          (evt)
  );

  kt_meta_fifo u_meta_fifo (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .push_i (meta_push),
      .data_i (meta_in),
      .pop_i  (meta_pop),
      .valid_o(meta_valid),
      .data_o (meta_head),
      .level_o(meta_level)
  );

  // The update pipeline pops only a valid head
  assign meta_pop = meta_valid && pop_enable;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // TESTBENCH STATE
  // ---------------------------------------------------------------------------
  report_t                     report;
  traffic_t                    traffic;  // frame content
  rng_t                        rng_bus;  // cycle by cycle choices
  ref_parser_t                 ref_parser;
  ref_key_parser_t             ref_key;
  longint unsigned             cycle;

  // Knobs, in percent
  int unsigned                 gap_pct;
  int unsigned                 sink_pct;
  int unsigned                 pop_pct;
  int unsigned                 cfg_pct;
  bit                          pop_stop;

  // Source
  frame_t                      frame_q                            [$];
  frame_t                      cur_frame;
  ref_result_t                 cur_exp;
  int unsigned                 beat_idx;
  bit                          mid;
  int unsigned                 tb_seq;
  int unsigned                 since_reset;

  // Expectations
  ref_result_t                 push_q                             [$];
  ref_result_t                 pop_q                              [$];
  passthrough_t                pass_check;
  int unsigned                 inflight;
  bit                          prev_m_tready;

  // Totals
  int unsigned                 records_done;
  int unsigned exp_rx_pkt, obs_rx_pkt;
  int unsigned exp_not_keyed, obs_not_keyed;
  int unsigned exp_no_l4, obs_no_l4;
  int unsigned exp_parse_err, obs_parse_err;
  int unsigned exp_len_sat, obs_len_sat;
  int unsigned exp_late, obs_late;
  int unsigned obs_stall, exp_stall;
  int unsigned seen_keyed, seen_pay_full, seen_close5, seen_admit_block;
  int unsigned seen_push_accept, seen_push_accept_limit;  // first beat accepted as a record leaves
  int unsigned seen_kind[3], seen_l4[3], seen_key_close3;
  longint unsigned last_latency;  // first beat to push, of the last record

  function automatic kt_cfg_t random_cfg();
    kt_cfg_t value;
    value.port_mode  = rng_bus.chance(50);
    value.key_v6     = rng_bus.chance(40);
    value.ent_m      = kt_ent_m_e'(rng_bus.below(3));
    value.ent_n      = KT_ENT_N_W'(rng_bus.range(KT_ENT_N_MIN, KT_ENT_N_MAX));
    value.ent_thr    = KT_SAMPLE_W'(rng_bus.next());
    value.wexp       = KT_WEXP_W'(rng_bus.range(KT_WEXP_MIN, KT_WEXP_MAX));
    value.tscale     = KT_TSCALE_W'(rng_bus.range(0, KT_TSCALE_MAX));
    value.bank       = rng_bus.chance(50);
    value.bank_valid = rng_bus.chance(70);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE CHECKS AND DRIVE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (s_tready !== 1'b0) report.fail("s_axis_tready high in reset");
      if (m_tvalid !== 1'b0) report.fail("m_pkt_tvalid high in reset");
      if (meta_push !== 1'b0) report.fail("metadata push in reset");
      if (meta_valid !== 1'b0) report.fail("metadata FIFO valid in reset");
      cur_frame = null;
      cur_exp = null;
      mid = 0;
      tb_seq = 0;
      inflight = 0;
      since_reset = 0;
      push_q.delete();
      pop_q.delete();
      pass_check.clear();
      prev_m_tready = 0;
      s_tvalid   <= 1'b0;
      m_tready   <= 1'b0;
      pop_enable <= 1'b0;
    end else begin
      step();
    end
    time_ns <= time_ns + 64'(rng_bus.range(
        1, 4
    )) + (rng_bus.chance(
        1
    ) ? 64'(rng_bus.next()) : 64'd0);
    if (rng_bus.chance(cfg_pct)) cfg <= random_cfg();
  end

  task automatic step();
    bit accept, first_accept, admit;
    kt_evt_t      own;
    source_beat_t next;

    since_reset++;
    accept = s_tvalid && s_tready;
    first_accept = accept && !mid;
    admit = enable && (int'(meta_level) + inflight < KT_ADMIT_D);

    // Flow control
    if (s_tready && !(mid || admit)) report.fail("s_axis_tready high without admission");
    if (since_reset > 2 && prev_m_tready && (mid || admit) && !s_tready) begin
      report.fail("s_axis_tready low with room and m_pkt ready");
    end
    if (s_tvalid && !mid && enable && !admit) seen_admit_block++;
    if (first_accept && meta_push) begin
      seen_push_accept++;
      if (int'(meta_level) + inflight == KT_ADMIT_D - 1) seen_push_accept_limit++;
    end
    if (busy !== (inflight != 0 || first_accept)) report.fail("busy_o wrong");

    // Events owned by the parser
    own = evt;
    if (own.rx_pkt !== first_accept) report.fail("evt rx_pkt wrong");
    if (own.rx_stall !== (s_tvalid && !s_tready && enable)) report.fail("evt rx_stall wrong");
    if (s_tvalid && !s_tready && enable) exp_stall++;
    obs_stall += own.rx_stall;
    obs_rx_pkt += own.rx_pkt;
    obs_late += own.late_keep;
    obs_not_keyed += own.not_keyed;
    obs_no_l4 += own.no_l4;
    obs_parse_err += own.parse_err;
    obs_len_sat += own.len_sat;
    if (!meta_push && (own.not_keyed || own.no_l4 || own.parse_err || own.len_sat)) begin
      report.fail("record event without a push");
    end
    own.rx_pkt    = 0;
    own.rx_port   = first_accept ? '0 : evt.rx_port;
    own.rx_stall  = 0;
    own.not_keyed = 0;
    own.no_l4     = 0;
    own.parse_err = 0;
    own.late_keep = 0;
    own.len_sat   = 0;
    if (own !== '0) report.fail($sformatf("events outside the parser's fields: %h", own));

    // Accepted beat
    if (accept) begin
      if (cur_frame == null) begin
        report.fail("beat accepted with nothing offered");
      end else begin
        if (first_accept) begin
          // The full-key parser's record holds only the sequence number and port
          if (FullKey) begin
            cur_exp = ref_key.parse(cur_frame, cfg.port_mode);
            cur_exp.meta.seq = KT_SEQ_W'(tb_seq);
          end else begin
            cur_exp = ref_parser.parse(cur_frame, cfg.port_mode, cfg.key_v6);
            cur_exp.meta.seq = KT_SEQ_W'(tb_seq);
            cur_exp.meta.arrival = KT_TIME_W'(time_ns >> cfg.tscale);
            cur_exp.meta.ent_m = cfg.ent_m;
            cur_exp.meta.ent_n = cfg.ent_n;
            cur_exp.meta.ent_thr = cfg.ent_thr;
            cur_exp.meta.wexp = cfg.wexp;
            cur_exp.meta.bank = cfg.bank;
            cur_exp.meta.bank_valid = cfg.bank_valid;
            exp_not_keyed += !cur_exp.meta.keyed;
            exp_no_l4 += cur_exp.meta.no_l4;
            exp_parse_err += cur_exp.meta.parse_err;
            exp_len_sat += cur_exp.len_sat;
          end
          if (evt.rx_port !== cur_exp.meta.port) report.fail("evt rx_port wrong");
          if (!enable || !admit) report.fail("first beat accepted without admission");
          push_q.push_back(cur_exp);
          tb_seq++;
          inflight++;
          exp_rx_pkt++;
          exp_late += cur_exp.late_faults;
        end
        cur_exp.accept_cycle.push_back(cycle);
        pass_check.beat_q.push_back({s_tuser, s_tlast, s_tkeep, s_tdata});
        beat_idx++;
        mid = !s_tlast;
        if (s_tlast) cur_frame = null;
      end
    end

    // Packet stream out
    pass_check.sample(report, {m_tuser, m_tlast, m_tkeep, m_tdata}, m_tvalid, m_tready);
    prev_m_tready = m_tready;

    // Record pushed by the parser
    if (meta_push) begin
      if (push_q.size() == 0) report.fail("record pushed for no packet");
      else begin
        ref_result_t want;
        want = push_q.pop_front();
        report.check_meta("push", meta_in, want.meta);
        if (want.accept_cycle.size() <= want.close_beat) begin
          report.fail($sformatf(
                      "seq %0d pushed before its close beat %0d", want.meta.seq, want.close_beat));
        end else if (cycle - want.accept_cycle[want.close_beat] > PushLatency) begin
          report.fail($sformatf(
                      "seq %0d pushed %0d cycles after its close beat",
                      want.meta.seq,
                      cycle - want.accept_cycle[want.close_beat]
                      ));
        end
        if (evt.not_keyed !== (!FullKey && !want.meta.keyed))
          report.fail("evt not_keyed wrong at push");
        if (evt.no_l4 !== want.meta.no_l4) report.fail("evt no_l4 wrong at push");
        if (evt.parse_err !== want.meta.parse_err) report.fail("evt parse_err wrong at push");
        if (evt.len_sat !== (!FullKey && want.len_sat)) report.fail("evt len_sat wrong at push");
        if (FullKey) check_key(want);
        last_latency = cycle - want.accept_cycle[0];
        seen_keyed += want.meta.keyed;
        seen_pay_full += (want.meta.pay_bytes == KT_WIN_BYTES);
        seen_close5 += (want.close_beat == 5);
        inflight--;
        pop_q.push_back(want);
      end
    end

    // FIFO head taken by the pipeline
    if (meta_pop) begin
      if (pop_q.size() == 0) report.fail("FIFO popped while the testbench expects it empty");
      else begin
        ref_result_t want;
        want = pop_q.pop_front();
        report.check_meta("pop", meta_head, want.meta);
        records_done++;
      end
    end
    if (int'(meta_level) != pop_q.size() + (meta_pop ? 1 : 0) - (meta_push ? 1 : 0)) begin
      report.fail($sformatf("FIFO level %0d, expected %0d", meta_level, pop_q.size()));
    end

    // Next source beat, held until accepted
    if (!s_tvalid || accept) begin
      next = next_source_beat(frame_q, cur_frame, beat_idx, s_tuser, gap_pct, rng_bus);
      {s_tvalid, s_tuser, s_tlast, s_tkeep, s_tdata} <= next;
    end

    m_tready   <= rng_bus.chance(sink_pct);
    pop_enable <= !pop_stop && rng_bus.chance(pop_pct);
  endtask

  function automatic void check_key(ref_result_t want);
    string tag;
    tag = $sformatf("key seq %0d", want.meta.seq);
    if (key_kind !== want.kind) begin
      report.fail($sformatf("%s: kind %s, expected %s", tag, key_kind.name(), want.kind.name()));
    end
    if (key_full !== want.key) begin
      report.fail($sformatf("%s: key\n  got      %h\n  expected %h", tag, key_full, want.key));
    end
    seen_kind[want.kind]++;
    if (want.kind == KT_FRAME_IP) seen_l4[want.key.l4_state]++;
    if (want.kind == KT_FRAME_IP && want.close_beat == 3) seen_key_close3++;
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCE HELPERS
  // ---------------------------------------------------------------------------
  task automatic wait_drained(string phase);
    int unsigned waited;
    waited = 0;
    while ((frame_q.size() != 0 || cur_frame != null || push_q.size() != 0 || pop_q.size() != 0
            || pass_check.beat_q.size() != 0) && waited < TimeoutCycles) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= TimeoutCycles) begin
      report.fail($sformatf(
                  "%s: traffic did not drain (frames %0d, pushes %0d, pops %0d, beats %0d)",
                  phase,
                  frame_q.size(),
                  push_q.size(),
                  pop_q.size(),
                  pass_check.beat_q.size()
                  ));
    end
    repeat (10) @(posedge clk);
    check_totals(phase);
  endtask

  function automatic void check_totals(string phase);
    if (obs_rx_pkt != exp_rx_pkt)
      report.fail($sformatf("%s: rx_pkt %0d, expected %0d", phase, obs_rx_pkt, exp_rx_pkt));
    if (obs_not_keyed != exp_not_keyed)
      report.fail($sformatf("%s: not_keyed %0d, expected %0d", phase, obs_not_keyed, exp_not_keyed
                  ));
    if (obs_no_l4 != exp_no_l4)
      report.fail($sformatf("%s: no_l4 %0d, expected %0d", phase, obs_no_l4, exp_no_l4));
    if (obs_parse_err != exp_parse_err)
      report.fail($sformatf("%s: parse_err %0d, expected %0d", phase, obs_parse_err, exp_parse_err
                  ));
    if (obs_len_sat != exp_len_sat)
      report.fail($sformatf("%s: len_sat %0d, expected %0d", phase, obs_len_sat, exp_len_sat));
    if (obs_late != exp_late)
      report.fail($sformatf("%s: late_keep %0d, expected %0d", phase, obs_late, exp_late));
    if (obs_stall != exp_stall)
      report.fail($sformatf("%s: rx_stall %0d, expected %0d", phase, obs_stall, exp_stall));
    $display("%s: %0d records, %0d beats, %0d stall cycles, %0d late faults, %0d errors so far",
             phase, records_done, pass_check.beats_done, obs_stall, obs_late, report.errors);
  endfunction

  function automatic void clear_totals();
    {exp_rx_pkt, obs_rx_pkt, exp_not_keyed, obs_not_keyed, exp_no_l4, obs_no_l4} = '0;
    {exp_parse_err, obs_parse_err, exp_len_sat, obs_len_sat, exp_late, obs_late} = '0;
    {exp_stall, obs_stall} = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // RANDOM FRAMES
  // ---------------------------------------------------------------------------

  task automatic random_frames(int unsigned count, string phase);
    for (int unsigned n = 0; n < count; n++) begin
      frame_q.push_back(FullKey ? traffic.random_key_frame(phase) : traffic.random_frame(phase));
      while (frame_q.size() > 8) @(posedge clk);
    end
  endtask

  task automatic directed(logic [KT_USER_W-1:0] port);
    traffic.port_mode = cfg.port_mode;
    traffic.key_v6 = cfg.key_v6;
    traffic.directed(port);
    if (FullKey) begin
      traffic.directed_key(port);
      traffic.cuts_key(port);
    end
    while (traffic.out.size() != 0) frame_q.push_back(traffic.out.pop_front());
  endtask

  // Cycles from first beat to push of one frame sent alone at full rate
  task automatic latency(string name, pkt_spec_t spec);
    set_knobs(0, 100, 100, 0);
    frame_q.push_back(traffic.make(name, spec, 0));
    wait_drained(name);
    $display("latency %s: %0d cycles from first beat to push", name, last_latency);
  endtask

  // ---------------------------------------------------------------------------
  // TEST SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic set_knobs(int unsigned gap, int unsigned sink, int unsigned pop,
                           int unsigned cfg_change);
    gap_pct  = gap;
    sink_pct = sink;
    pop_pct  = pop;
    cfg_pct  = cfg_change;
  endtask

  task automatic reset_pulse(int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    clear_totals();
  endtask

  initial begin
    int unsigned seed;
    byte_q_t     check;
    string       digits;
    int unsigned accepted;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_parser: seed %0d", seed);
    report = new();
    traffic = new(seed, report);
    rng_bus = new(seed + 1000);
    ref_parser = new();
    ref_key = new();
    pass_check = new();
    cycle = 0;
    pop_stop = 0;
    set_knobs(0, 100, 100, 0);
    clear_totals();
    {records_done, seen_keyed, seen_pay_full, seen_close5, seen_admit_block} = '0;

    // Reference CRCs against the published check values
    digits = "123456789";
    foreach (digits[i]) check.push_back(8'(digits[i]));
    if (crc_reflected(check, PolyIeee) != 32'hCBF4_3926)
      report.fail("reference CRC-32 check value");
    if (crc_reflected(check, PolyCastagnoli) != 32'hE306_9283)
      report.fail("reference CRC-32C check value");

    // Reset falls after time zero so it also reaches designs started from a
    // random two-state value
    rst_n = 1'b1;
    enable = 1'b0;
    time_ns = {rng_bus.next(), rng_bus.next()};
    cfg = random_cfg();
    cfg.port_mode = 0;
    cfg.key_v6 = 0;
    s_tvalid = 1'b0;
    m_tready = 1'b0;
    pop_enable = 1'b0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Nothing enters before the table sweep is done
    frame_q.push_back(traffic.make("before enable", traffic.tcp4(10), 0));
    repeat (40) @(posedge clk);
    if (records_done != 0 || inflight != 0 || tb_seq != 0)
      report.fail("packet accepted while enable_i low");
    if (obs_stall != 0) report.fail("rx_stall counted while enable_i low");
    enable <= 1'b1;
    wait_drained("enable");

    // Directed, in both port and key modes
    directed(2'd3);
    wait_drained("directed 1x100G ipv4 keys");
    @(posedge clk);
    cfg.port_mode <= 1'b1;
    cfg.key_v6 <= 1'b1;
    @(posedge clk);
    directed(2'd2);
    wait_drained("directed 4x25G ipv6 keys");
    @(posedge clk);
    cfg.key_v6 <= 1'b0;
    @(posedge clk);
    directed(2'd1);
    wait_drained("directed 4x25G ipv4 keys");

    // Directed again under backpressure and gaps
    set_knobs(30, 40, 30, 0);
    directed(2'd0);
    wait_drained("directed with backpressure");

    // Back-to-back two-beat frames, m_pkt stalling
    set_knobs(0, 50, 100, 3);
    for (int n = 0; n < 300; n++) begin
      frame_q.push_back(traffic.make("two-beat", traffic.udp4(22), KT_USER_W'(n)));
      while (frame_q.size() > 8) @(posedge clk);
    end
    wait_drained("two-beat with m_pkt backpressure");
    set_knobs(0, 100, 100, 0);
    for (int n = 0; n < 200; n++) begin
      frame_q.push_back(traffic.make("two-beat", traffic.udp4(22), KT_USER_W'(n)));
      while (frame_q.size() > 8) @(posedge clk);
    end
    wait_drained("two-beat at full rate");

    // Admission limit with the FIFO not popped
    set_knobs(0, 100, 100, 0);
    pop_stop = 1;
    accepted = tb_seq;
    for (int n = 0; n < 6; n++) begin
      pkt_spec_t spec;
      spec = traffic.raw(16'h88B5, 16);
      spec.pad_to = 0;
      frame_q.push_back(traffic.make("admission one beat", spec, 0));
    end
    repeat (60) @(posedge clk);
    if (tb_seq - accepted != KT_ADMIT_D)
      report.fail($sformatf("%0d packets admitted with the FIFO stopped", tb_seq - accepted));
    if (meta_level != KT_ADMIT_D) report.fail("FIFO level not at the admission limit");
    if (!s_tvalid || s_tready) report.fail("first beat not held at the admission limit");
    pop_stop = 0;
    wait_drained("admission short frames");
    pop_stop = 1;
    accepted = tb_seq;
    for (int n = 0; n < 3; n++) frame_q.push_back(traffic.make("admission", traffic.udp4(4), 0));
    frame_q.push_back(traffic.make("admission long", traffic.udp4(900), 0));
    frame_q.push_back(traffic.make("admission", traffic.udp4(4), 0));
    repeat (100) @(posedge clk);
    if (tb_seq - accepted != KT_ADMIT_D)
      report.fail("long packet did not fill the admission limit");
    if (pass_check.beat_q.size() != 0) report.fail("long packet stalled in mid-packet");
    pop_stop = 0;
    wait_drained("admission long frame");

    // One-beat frames back to back with the FIFO popped at once, so first
    // beats meet pushes while one packet below the admission limit
    set_knobs(0, 100, 100, 0);
    {seen_push_accept, seen_push_accept_limit} = '0;
    for (int n = 0; n < 100; n++) begin
      pkt_spec_t spec;
      spec = traffic.raw(16'h88B5, 16);
      spec.pad_to = 0;
      frame_q.push_back(traffic.make("first beat with push", spec, KT_USER_W'(n)));
      while (frame_q.size() > 8) @(posedge clk);
    end
    wait_drained("first beat with push");
    if (seen_push_accept_limit == 0)
      report.fail("no first beat accepted with a push one below the admission limit");
    $display("first beat with push: %0d cycles, %0d of them one below the limit", seen_push_accept,
             seen_push_accept_limit);

    // Random traffic
    set_knobs(0, 100, 100, 5);
    random_frames(1500, "random full rate");
    wait_drained("random full rate");
    set_knobs(20, 70, 40, 5);
    random_frames(1500, "random with stalls");
    wait_drained("random with stalls");
    set_knobs(50, 30, 20, 10);
    random_frames(500, "random slow");
    wait_drained("random slow");

    // Reset in mid-traffic, then traffic offered in the first cycle after it
    set_knobs(0, 80, 60, 5);
    random_frames(40, "before reset");
    repeat (7) @(posedge clk);
    reset_pulse(3);
    if (tb_seq != 0) report.fail("sequence not restarted by reset");
    random_frames(400, "after reset");
    wait_drained("after reset");
    frame_q.delete();
    random_frames(20, "reset again");
    repeat (3) @(posedge clk);
    reset_pulse(2);
    random_frames(400, "after second reset");
    wait_drained("after second reset");

    if (FullKey) begin
      latency("deepest stack", traffic.chain6(8'd6, 100, 2,
              '{8'd0, 8'd43, 8'd44, 8'd60, 8'd60, 8'd43, 8'd60},
              '{8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0}));
      latency("ipv4 tcp", traffic.tcp4(6));
      foreach (seen_kind[i]) begin
        if (seen_kind[i] == 0) report.fail($sformatf("no frame of kind %0d", i));
        if (seen_l4[i] == 0) report.fail($sformatf("no IP frame of L4 state %0d", i));
      end
      if (seen_key_close3 == 0 || seen_admit_block == 0)
        report.fail("a class of key was never produced");
      $display("tb_parser: kinds IP %0d, non-IP %0d, unparsed %0d", seen_kind[0], seen_kind[1],
               seen_kind[2]);
      $display("tb_parser: L4 present %0d, absent %0d, unknown %0d, %0d closed on beat 3",
               seen_l4[0], seen_l4[1], seen_l4[2], seen_key_close3);
    end else if (seen_keyed == 0 || seen_pay_full == 0 || seen_close5 == 0
                 || seen_admit_block == 0) begin
      report.fail("a class of record was never produced");
    end
    $display("tb_parser: %0d records and %0d beats checked", records_done, pass_check.beats_done);
    if (!FullKey) begin
      $display("tb_parser: %0d keyed, %0d full windows, %0d closed on beat 5", seen_keyed,
               seen_pay_full, seen_close5);
    end
    if (report.errors != 0) $fatal(1, "tb_parser: FAILED with %0d errors", report.errors);
    $display("tb_parser: PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd200_000_000);
    $fatal(1, "tb_parser: watchdog expired");
  end

endmodule
