// Rate unit testbench: snapshot rule, increments against a wide reference, throughput and flow control.

module tb_pol_rate;
  import kt_pkg::*;
  import kt_pol_pkg::*;

  localparam int LatencyMax = 4;  // op at issue after acceptance, cycles
  localparam int SlotCycles = 3;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic            [  KT_VRD_W-1:0] s_vrd_tdata = '0;
  logic                             s_vrd_tvalid = 1'b0;
  logic                             s_vrd_tready;
  logic                             rec_valid = 1'b0;
  kp_rec_t                          rec = '0;
  logic                             rec_pop;
  kp_class_map_t                    class_map = '0;
  kp_profile_set_t                  profiles = '0;
  logic                             hold = 1'b0;
  logic                             init_done = 1'b0;
  logic                             op_valid;
  kp_op_t                           op;
  logic                             op_ready = 1'b0;
  logic                             held_valid;
  logic            [  KP_TAT_W-1:0] held_now;
  kp_evt_t                          evt;

  always #5 clk = !clk;

  kt_pol_rate u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_vrd_tdata_i (s_vrd_tdata),
      .s_vrd_tvalid_i(s_vrd_tvalid),
      .s_vrd_tready_o(s_vrd_tready),
      .rec_valid_i   (rec_valid),
      .rec_i         (rec),
      .rec_pop_o     (rec_pop),
      .class_map_i   (class_map),
      .profiles_i    (profiles),
      .hold_i        (hold),
      .init_done_i   (init_done),
      .op_valid_o    (op_valid),
      .op_o          (op),
      .op_ready_i    (op_ready),
      .held_valid_o  (held_valid),
      .held_now_o    (held_now),
      .evt_o         (evt)
  );

  // ---------------------------------------------------------------------------
  // REFERENCE
  // ---------------------------------------------------------------------------
  int n_pass = 0;
  int n_fail = 0;
  int ties = 0;  // L x T exactly half a unit above a whole one

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail < 30) $display("%0t ERROR %s", $time, what);
    end
  endfunction

  // inc = (L * MAN * 2^EXP + 2^17) >> 18, in wide arithmetic
  function automatic logic [KP_INC_W-1:0] ref_inc(input int len, input int man, input int exp);
    logic [127:0] x;
    x = 128'(len) * 128'(man) * (128'(1) << exp);
    if (x[17:0] == 18'h20000) ties++;
    x = (x + (128'(1) << 17)) >> 18;
    if (x >= (128'(1) << KP_INC_W)) begin
      n_fail++;
      $display("%0t ERROR test profile out of range: L %0d MAN %0d EXP %0d", $time, len, man, exp);
    end
    return x[KP_INC_W-1:0];
  endfunction

  // The profile range rule for the largest frame, TOL left out
  function automatic bit t_in_range(input int man, input int exp);
    return ((128'(16383) * 128'(man)) << exp) < (128'(1) << 56);
  endfunction

  function automatic kp_op_t ref_op(input logic [KT_VRD_W-1:0] vrd, input kp_rec_t r,
                                    input kp_class_map_t cmap, input kp_profile_set_t profs);
    kt_verdict_t v;
    kp_class_t   entry;
    kp_profile_t pa;
    kp_profile_t pb;
    kp_op_t      o;
    v       = kt_verdict_t'(vrd);
    entry   = cmap[v.cls];
    pa      = profs[entry.a_prof];
    pb      = profs[entry.b_prof];
    o       = '0;
    o.vrd   = vrd;
    o.rec   = r;
    o.cls   = entry;
    o.a.en  = entry.a_en;
    o.a.inc = ref_inc(int'(r.len), int'(pa.man), int'(pa.exp));
    o.a.tol = pa.tol;
    o.b.en  = entry.b_en;
    o.b.inc = ref_inc(int'(r.len), int'(pb.man), int'(pb.exp));
    o.b.tol = pb.tol;
    return o;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS STATE
  // ---------------------------------------------------------------------------
  typedef struct {
    kp_rec_t             rec;
    logic [KT_VRD_W-1:0] vrd;
  } packet_t;

  packet_t         pkts         [$];  // every packet, in order
  int              rec_arrived = 0;  // records pushed by the join so far
  int              vrd_arrived = 0;  // verdicts offered by kt_top so far
  int              accepted = 0;
  int              issued = 0;

  kp_op_t          expect_q     [$];
  logic [KP_INC_W-1:0] stated_inc[$];
  longint          accept_cycle [$];
  longint          cyc = 0;
  longint          last_accept = -1;
  int              accept_gaps  [int];

  // Knobs, in percent per cycle
  int              p_rec = 100;
  int              p_vrd = 100;
  int              p_ready = 100;
  int              p_hold = 0;
  bit              cfg_churn = 0;  // rewrite the class map and profiles every cycle
  bit              latency_check = 0;
  bit              probe_ready = 1;

  kp_op_t          prev_op;
  logic            prev_stalled = 1'b0;
  int              max_latency = 0;
  int              ops_seen = 0;

  function automatic kp_profile_t random_profile();
    kp_profile_t p;
    p.man = KP_MAN_W'($urandom);
    p.exp = KP_EXP_W'($urandom);
    if ($urandom_range(3) == 0) p.man = KP_MAN_W'($urandom_range(64));
    while (!t_in_range(int'(p.man), int'(p.exp))) p.exp = p.exp - 1'b1;
    p.tol = KP_TOL_W'($urandom);
    return p;
  endfunction

  // Byte times whose L x T lands on a rounding tie for some frame lengths
  function automatic kp_profile_t tie_profile();
    kp_profile_t p;
    int s;
    int b;
    p.exp = KP_EXP_W'($urandom_range(17));
    s     = 17 - int'(p.exp);
    b     = (s > 15) ? 15 : $urandom_range(s < 15 ? s : 15);
    p.man = KP_MAN_W'((($urandom | 1) << b) & 32'hFFFF);
    p.tol = KP_TOL_W'($urandom);
    return p;
  endfunction

  function automatic void randomize_config();
    for (int c = 0; c < KP_CLASSES; c++) class_map[c] = kp_class_t'($urandom);
    for (int p = 0; p < KP_PROFILES; p++) begin
      profiles[p] = ($urandom_range(3) == 0) ? tie_profile() : random_profile();
    end
  endfunction

  function automatic kp_rec_t random_rec();
    kp_rec_t r;
    r.keyed   = $urandom_range(1);
    r.set     = {KP_SET_W'($urandom), KP_SET_W'($urandom)};
    r.tag     = KP_TAG_W'($urandom);
    r.len_sat = $urandom_range(1);
    r.now     = {14'($urandom), $urandom};
    case ($urandom_range(5))
      0: r.len = KP_LEN_W'(KP_LEN_MAX);
      1: r.len = KP_LEN_W'($urandom_range(60, 64));
      2: r.len = KP_LEN_W'(1) << $urandom_range(13);  // with tie profiles
      3: r.len = KP_LEN_W'((($urandom | 1) << $urandom_range(13)));
      default: r.len = KP_LEN_W'($urandom);
    endcase
    return r;
  endfunction

  function automatic void add_packets(input int n);
    for (int i = 0; i < n; i++) begin
      packet_t p;
      p.rec = random_rec();
      p.vrd = {$urandom, $urandom};
      pkts.push_back(p);
    end
  endfunction

  function automatic void add_packet(input int len, input int cls);
    packet_t     p;
    kt_verdict_t v;
    p.rec     = random_rec();
    p.rec.len = KP_LEN_W'(len);
    v         = kt_verdict_t'({$urandom, $urandom});
    v.cls     = KT_CLASS_W'(cls);
    p.vrd     = v;
    pkts.push_back(p);
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE LOOP
  // ---------------------------------------------------------------------------
  // Tests act 1 ns after the edge and this loop 2 ns after it. Outputs are
  // sampled 2 ns before the edge, and the handshakes of the sampled cycle
  // take effect at the edge.
  initial begin
    bit took_vrd;
    bit took_op;
    bit prev_valid;
    bit prev_took;
    logic ready_before;
    kp_evt_t others;
    kp_op_t e;
    logic [KP_INC_W-1:0] sa;
    logic [KP_INC_W-1:0] sb;
    took_vrd   = 0;
    prev_valid = 0;
    prev_took  = 0;
    forever begin
      @(posedge clk);
      cyc++;
      #2;
      if (took_vrd && rst_n) begin
        rec_arrived--;
        vrd_arrived--;
        void'(pkts.pop_front());
      end
      if (rst_n) begin
        if (rec_arrived < pkts.size() && $urandom_range(99) < p_rec) rec_arrived++;
        if (vrd_arrived < pkts.size() && $urandom_range(99) < p_vrd) vrd_arrived++;
      end
      // A join record stays until popped, and a verdict stays until accepted
      rec_valid = (rec_arrived > 0);
      rec = rec_valid ? pkts[0].rec : random_rec();
      s_vrd_tvalid = (vrd_arrived > 0);
      s_vrd_tdata = s_vrd_tvalid ? pkts[0].vrd : {$urandom, $urandom};
      hold = ($urandom_range(99) < p_hold);
      op_ready = ($urandom_range(99) < p_ready);
      if (cfg_churn) randomize_config();

      #6;
      if (!rst_n) begin
        check(!s_vrd_tready && !op_valid && !rec_pop && !held_valid, "outputs low in reset");
        took_vrd   = 0;
        prev_valid = 0;
        continue;
      end

      // Ready never follows valid: flip valid between edges and look again
      if (probe_ready) begin
        ready_before = s_vrd_tready;
        s_vrd_tvalid = !s_vrd_tvalid;
        #0.2;
        check(s_vrd_tready === ready_before, "s_vrd_tready follows s_vrd_tvalid");
        s_vrd_tvalid = !s_vrd_tvalid;
        #0.2;
      end

      took_vrd = s_vrd_tvalid && s_vrd_tready;
      took_op  = op_valid && op_ready;

      check(!(s_vrd_tready && hold), "ready in hold");
      check(!(s_vrd_tready && !rec_valid), "ready without a record");
      check(rec_pop === took_vrd, "pop with acceptance");
      check(evt.in_stall === (init_done && s_vrd_tvalid && !s_vrd_tready), "in_stall event");
      others = evt;
      others.in_stall = 1'b0;
      check(others === '0, "rate drives only in_stall");

      // Accepted and not issued
      check(held_valid === (expect_q.size() != 0), "held_valid");
      if (expect_q.size() != 0) check(held_now === expect_q[0].rec.now, "held_now is the oldest");

      // Issue register holds while stalled
      if (prev_stalled) check(op_valid && op === prev_op, "op changed while stalled");
      prev_stalled = op_valid && !op_ready;
      prev_op = op;

      // Latency from acceptance to the first cycle at issue
      if (latency_check && op_valid && (!prev_valid || prev_took) && accept_cycle.size() != 0)
      begin
        if (cyc - accept_cycle[0] > max_latency) max_latency = int'(cyc - accept_cycle[0]);
      end
      prev_valid = op_valid;
      prev_took  = took_op;

      if (took_op) begin
        if (expect_q.size() == 0) begin
          check(0, "op without an accepted verdict");
        end else begin
          e = expect_q.pop_front();
          void'(accept_cycle.pop_front());
          check(op === e, $sformatf(
                "op %0d: a.inc %0d b.inc %0d a.tol %0d b.tol %0d cls %h, expected %0d %0d %0d %0d %h",
                issued, op.a.inc, op.b.inc, op.a.tol, op.b.tol, op.cls, e.a.inc, e.b.inc, e.a.tol,
                e.b.tol, e.cls));
          if (stated_inc.size() != 0) begin
            sa = stated_inc.pop_front();
            sb = stated_inc.pop_front();
            check(op.a.inc === sa && op.b.inc === sb, $sformatf(
                  "stated increments %0d %0d, got %0d %0d", sa, sb, op.a.inc, op.b.inc));
          end
          issued++;
        end
      end


      if (took_vrd) begin
        expect_q.push_back(ref_op(s_vrd_tdata, rec, class_map, profiles));
        accept_cycle.push_back(cyc);
        if (last_accept >= 0) accept_gaps[int'(cyc-last_accept)]++;
        last_accept = cyc;
        accepted++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  task automatic step(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic set_knobs(input int rec_pct, input int vrd_pct, input int ready_pct,
                           input int hold_pct);
    p_rec   = rec_pct;
    p_vrd   = vrd_pct;
    p_ready = ready_pct;
    p_hold  = hold_pct;
  endtask

  task automatic drain();
    int guard = 0;
    cfg_churn = 0;
    set_knobs(100, 100, 100, 0);
    while ((pkts.size() != 0 || expect_q.size() != 0) && guard < 100000) begin
      step();
      guard++;
    end
    step(8);
    check(pkts.size() == 0 && expect_q.size() == 0, $sformatf(
          "drained: %0d packets left, %0d ops pending", pkts.size(), expect_q.size()));
    check(accepted == issued, $sformatf("%0d accepted, %0d issued", accepted, issued));
  endtask

  // ---------------------------------------------------------------------------
  // TESTS
  // ---------------------------------------------------------------------------
  // Stated increments: E8's 1 Mb/s with 9,000-byte frames (T = 8,000 ns per
  // byte, 72 ms in 1/64 ns units), and rounding ties, which go up.
  task automatic test_stated_increments();
    int start;
    $display("stated increments");
    class_map = '0;
    profiles = '0;
    class_map[1].a_prof = 4'd1;
    class_map[1].a_en = 1'b1;
    class_map[1].b_prof = 4'd2;
    class_map[1].b_en = 1'b1;
    profiles[1] = '{tol: 30'd1000, exp: 5'd21, man: 16'd64000};  // 8,000 ns per byte
    profiles[2] = '{tol: 30'd7, exp: 5'd0, man: 16'd32768};  // 2^-9 ns per byte
    class_map[2].a_prof = 4'd3;
    class_map[2].b_prof = 4'd4;
    profiles[3] = '{tol: 30'd0, exp: 5'd17, man: 16'd3};  // 1.5 units per byte
    profiles[4] = '{tol: 30'd0, exp: 5'd2, man: 16'd32767};  // just under half a unit
    start = issued;
    add_packet(9000, 1);
    add_packet(4, 1);
    add_packet(3, 1);
    add_packet(1, 2);
    add_packet(3, 2);
    add_packet(16383, 1);
    drain();
    check(issued - start == 6, "six ops");
  endtask

  // Directed values are checked again, as stated numbers, on the way out
  task automatic queue_stated();
    // 9000 x 64000 x 2^21 / 2^18 = 4,608,000,000; 9000 x 32768 / 2^18 = 1125
    stated_inc = '{39'd4608000000, 39'd1125};
    // 4 x 32768 = 2^17, a tie: 1; 4 x 64000 x 8 = 2,048,000
    stated_inc.push_back(39'd2048000);
    stated_inc.push_back(39'd1);
    // 3 x 32768 = 98,304, below half: 0
    stated_inc.push_back(39'd1536000);
    stated_inc.push_back(39'd0);
    // 1 x 3 x 2^17 = 1.5 units: 2; 1 x 32767 x 4 = 131,068, below half: 0
    stated_inc.push_back(39'd2);
    stated_inc.push_back(39'd0);
    // 3 x 3 x 2^17 = 4.5 units: 5; 3 x 32767 x 4 = 393,204 = 1.4999 units: 1
    stated_inc.push_back(39'd5);
    stated_inc.push_back(39'd1);
    // 16383 x 64000 x 8 = 8,388,096,000; 16383 x 32768 / 2^18 = 2047.875: 2048
    stated_inc.push_back(39'd8388096000);
    stated_inc.push_back(39'd2048);
  endtask

  // Every source ready: one op every three cycles, each at issue within
  // four cycles of its acceptance
  task automatic test_throughput();
    int start_acc;
    int n;
    $display("throughput");
    randomize_config();
    add_packets(3000);
    set_knobs(100, 100, 100, 0);
    step(10);
    accept_gaps.delete();
    last_accept = -1;
    latency_check = 1;
    max_latency = 0;
    start_acc = accepted;
    n = 3000;
    step(n);
    check(accepted - start_acc >= n / SlotCycles - 1, $sformatf(
          "%0d verdicts accepted in %0d cycles", accepted - start_acc, n));
    foreach (accept_gaps[g]) begin
      check(g <= SlotCycles, $sformatf("%0d acceptances %0d cycles apart", accept_gaps[g], g));
    end
    check(max_latency <= LatencyMax && max_latency > 0, $sformatf(
          "op at issue %0d cycles after acceptance", max_latency));
    latency_check = 0;
    drain();
  endtask

  // E4: class map and profiles rewritten in every cycle around each acceptance
  task automatic test_snapshot();
    $display("snapshot under configuration churn");
    add_packets(2000);
    cfg_churn = 1;
    set_knobs(70, 70, 60, 0);
    step(3000);
    set_knobs(100, 100, 100, 0);
    cfg_churn = 1;
    step(1500);
    // Held at issue for long stretches while the configuration churns
    set_knobs(100, 100, 10, 0);
    step(1500);
    drain();
  endtask

  task automatic test_hold();
    $display("hold");
    add_packets(1500);
    set_knobs(100, 100, 100, 50);
    step(1500);
    set_knobs(100, 100, 100, 100);
    begin
      int start = accepted;
      step(200);
      check(accepted == start, "no verdict accepted in hold");
    end
    set_knobs(60, 90, 70, 30);
    cfg_churn = 1;
    step(2000);
    drain();
  endtask

  task automatic test_backpressure();
    $display("op backpressure and sparse sources");
    add_packets(2000);
    set_knobs(100, 100, 0, 0);
    step(100);
    begin
      int start = accepted;
      step(200);
      check(accepted == start && accepted > issued, $sformatf(
            "acceptance stops with op_ready low (%0d accepted, %0d issued)", accepted, issued));
    end
    set_knobs(30, 100, 50, 0);
    step(2000);
    set_knobs(100, 20, 80, 10);
    step(2000);
    set_knobs(50, 50, 50, 20);
    cfg_churn = 1;
    step(3000);
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    step(3);
    rst_n = 1'b1;
    step(2);
    init_done = 1'b1;
    queue_stated();
    test_stated_increments();
    check(stated_inc.size() == 0, "stated increments all seen");
    test_throughput();
    test_snapshot();
    test_hold();
    test_backpressure();
    // Reset with ops in flight clears them
    add_packets(50);
    set_knobs(100, 100, 0, 0);
    step(20);
    rst_n = 1'b0;
    pkts.delete();
    rec_arrived = 0;
    vrd_arrived = 0;
    expect_q.delete();
    accept_cycle.delete();
    accepted = 0;
    issued = 0;
    prev_stalled = 1'b0;
    init_done = 1'b0;
    step(3);
    rst_n = 1'b1;
    // Sweep after reset: verdicts wait, and no stall is counted before INIT_DONE
    add_packets(300);
    set_knobs(100, 100, 100, 100);
    step(40);
    check(accepted == 0, "no verdict accepted during the sweep");
    init_done = 1'b1;
    cfg_churn = 1;
    set_knobs(80, 80, 80, 10);
    step(800);
    drain();
    check(ties > 100, $sformatf("%0d rounding ties", ties));
    $display("pol_rate: %0d rounding ties, %0d passed, %0d failed", ties, n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "rate unit test failed");
    $finish;
  end

endmodule
