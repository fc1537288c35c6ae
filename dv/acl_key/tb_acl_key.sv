// ACL key unit testbench: pass-through, one key per frame in order, and the admission rule.

module tb_acl_key;
  import kt_pkg::*;
  import kt_acl_pkg::*;

  import "DPI-C" function int ka_key_make_frames(input int seed, input int random_count);
  import "DPI-C" function int ka_key_frame_len(input int index);
  import "DPI-C" function int ka_key_frame_byte(input int index, input int offset);
  import "DPI-C" function int ka_key_frame_port(input int index);
  import "DPI-C" function string ka_key_frame_label(input int index);
  import "DPI-C" function void ka_key_expect(input int index, input int tuser, input int port_mode,
                                             input int keep_fault_beat, output bit [303:0] key,
                                             output int kind);

  localparam int BeatBytes = 32;
  localparam int AdmitLimit = 4;  // keys queued or being built
  localparam int KeyBudget = 11;  // first beat to key at the head, deepest stack
  localparam int RandomFrames = 600;
  localparam int TimeoutCycles = 200000;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          port_mode = 1'b0;
  logic           [       255:0] s_tdata = '0;
  logic           [        31:0] s_tkeep = '0;
  logic           [         1:0] s_tuser = '0;
  logic                          s_tlast = 1'b0;
  logic                          s_tvalid = 1'b0;
  logic                          s_tready;
  logic           [       255:0] m_tdata;
  logic           [        31:0] m_tkeep;
  logic           [         1:0] m_tuser;
  logic                          m_tlast;
  logic                          m_tvalid;
  logic                          m_tready = 1'b0;
  logic                          key_valid;
  logic                          key_ready = 1'b0;
  kt_full_key_t                  key;
  kt_frame_kind_e                kind;
  logic                          in_stall;

  always #5 clk = !clk;

  kt_acl_key u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .port_mode_i   (port_mode),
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
      .key_valid_o   (key_valid),
      .key_ready_i   (key_ready),
      .key_o         (key),
      .kind_o        (kind),
      .in_stall_o    (in_stall)
  );

  // ---------------------------------------------------------------------------
  // CHECKING
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [255:0] data;
    logic [31:0]  keep;
    logic [1:0]   user;
    logic         last;
  } beat_t;

  typedef struct {
    int           frame;
    bit [303:0]   key;
    int           kind;
    longint       first_cycle;
  } expect_t;

  int      n_pass = 0;
  int      n_fail = 0;
  longint  cyc = 0;
  beat_t   beats_out[$];
  expect_t keys_out[$];
  int      outstanding = 0;  // frames accepted and their keys not yet popped
  int      max_outstanding = 0;
  int      admit_refusals = 0;
  bit      mid = 0;  // the source is inside a frame
  int      frame_now = 0;
  int      fault_beat_now = -1;  // keep fault of the frame being sent, -1 for none
  int      n_faults = 0;
  int      n_first = 0;  // first beats accepted
  int      n_lost = 0;  // frames accepted and dropped by a reset
  int      n_resets = 0;
  bit      abort_frame = 0;  // a reset ends the frame being sent
  bit      keep_faults = 0;
  int      frames_keyed = 0;
  int      kind_count[3] = '{0, 0, 0};
  longint  key_head_cycle[int];
  longint  first_beat_cycle[int];
  int      sink_ready_run = 0;

  // Source and sink behaviour, set per phase
  int      gap_percent = 20;
  int      sink_percent = 70;
  int      pop_percent = 60;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 30) $display("%0t ERROR %s", $time, what);
    end
  endfunction

  // Every edge: inputs were set 1 ns after the previous edge, so what the
  // edge samples is what is visible here
  always @(posedge clk) begin
    if (!rst_n) begin
      // Nothing is taken or offered in reset, and what was in flight is lost.
      // The first edge of the run is skipped, because reset starts low there
      // without an edge of its own.
      if (cyc > 0) begin
        check(s_tready === 1'b0 && m_tvalid === 1'b0 && key_valid === 1'b0, "quiet in reset");
      end
      n_lost += outstanding;
      outstanding = 0;
      beats_out.delete();
      keys_out.delete();
      mid = 0;
    end else begin
      check(in_stall === (s_tvalid && !s_tready), "in_stall_o");

      // Input side, with the admission rule at every first beat
      if (s_tvalid && s_tready) begin
        beat_t b;
        b.data = s_tdata;
        b.keep = s_tkeep;
        b.user = s_tuser;
        b.last = s_tlast;
        beats_out.push_back(b);
        if (!mid) begin
          expect_t e;
          bit [303:0] key_value;
          int kind_value;
          check(outstanding < AdmitLimit, $sformatf(
                "first beat accepted with %0d keys queued or being built", outstanding));
          e.frame = frame_now;
          e.first_cycle = cyc;
          ka_key_expect(frame_now, int'(s_tuser), int'(port_mode), fault_beat_now, key_value,
                        kind_value);
          e.key  = key_value;
          e.kind = kind_value;
          keys_out.push_back(e);
          first_beat_cycle[frame_now] = cyc;
          outstanding++;
          n_first++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
        end
      end else if (s_tvalid && !mid && outstanding >= AdmitLimit) begin
        admit_refusals++;
      end

      // A beat inside a frame waits only for room in the slice, which a sink
      // that was ready for the last two cycles always leaves
      if (s_tvalid && mid && sink_ready_run >= 2) check(s_tready, "beat inside a frame stalled");

      // Pass-through
      if (m_tvalid && m_tready) begin
        if (beats_out.size() == 0) begin
          check(0, "m_pkt beat with no beat accepted");
        end else begin
          check(m_tdata === beats_out[0].data && m_tkeep === beats_out[0].keep
                && m_tuser === beats_out[0].user && m_tlast === beats_out[0].last,
                "m_pkt beat differs from the accepted beat");
          void'(beats_out.pop_front());
        end
      end

      // Keys in frame order
      if (key_valid && !key_head_cycle.exists(frames_keyed)) key_head_cycle[frames_keyed] = cyc;
      if (key_valid && key_ready) begin
        if (keys_out.size() == 0) begin
          check(0, "key popped with no frame accepted");
        end else begin
          check(key === keys_out[0].key && int'(kind) == keys_out[0].kind, $sformatf(
                "frame %0d (%s) key %h kind %0d, model %h kind %0d", keys_out[0].frame,
                ka_key_frame_label(keys_out[0].frame), key, kind,
                keys_out[0].key, keys_out[0].kind));
          kind_count[keys_out[0].kind]++;
          void'(keys_out.pop_front());
          frames_keyed++;
          outstanding--;
        end
      end
      check(!(key_ready && !key_valid), "testbench popped an empty FIFO");
      sink_ready_run = m_tready ? sink_ready_run + 1 : 0;
      if (s_tvalid && s_tready) mid = !s_tlast;
    end
    cyc++;
  end

  // ---------------------------------------------------------------------------
  // DRIVERS
  // ---------------------------------------------------------------------------
  task automatic step(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Sink and key consumer, random per cycle
  initial begin
    forever begin
      @(posedge clk);
      #1;
      m_tready  = ($urandom_range(99) < sink_percent);
      key_ready = key_valid && ($urandom_range(99) < pop_percent);
    end
  end

  // Keep values that break the keep rule, on any beat and on a last beat
  localparam logic [31:0] FaultKeep[6] = '{
      32'h0000_FFFF,
      32'h7FFF_FFFF,
      32'h00FF_00FF,
      32'hFFFF_FFFE,
      32'h0000_0000,
      32'h8000_0000
  };

  task automatic send_frame(input int index, input bit random_mode);
    int len = ka_key_frame_len(index);
    int port = ka_key_frame_port(index);
    int beats = (len + BeatBytes - 1) / BeatBytes;
    logic [31:0] fault_keep;
    fault_beat_now = -1;
    if (keep_faults && random_mode && $urandom_range(2) == 0) begin
      fault_beat_now = $urandom_range(0, (beats < 6 ? beats : 6) - 1);
      fault_keep = FaultKeep[(fault_beat_now == beats - 1) ? $urandom_range(2, 5) : $urandom_range(0, 5)];
      n_faults++;
    end
    for (int b = 0; b < beats; b++) begin
      while ($urandom_range(99) < gap_percent) begin
        s_tvalid = 1'b0;
        if (random_mode && b == 0) port_mode = $urandom_range(1);
        step();
      end
      // The mode counts only at the first beat
      if (random_mode && $urandom_range(3) == 0) port_mode = !port_mode;
      frame_now = index;
      s_tdata = '0;
      s_tkeep = '0;
      for (int j = 0; j < BeatBytes; j++) begin
        if (b * BeatBytes + j < len) begin
          s_tdata[8*j+:8] = 8'(ka_key_frame_byte(index, b * BeatBytes + j));
          s_tkeep[j] = 1'b1;
        end
      end
      if (b == fault_beat_now) s_tkeep = fault_keep;
      // TUSER is held on every beat, random inside a frame but the first
      s_tuser  = (b == 0) ? 2'(port) : 2'($urandom);
      s_tlast  = (b == beats - 1);
      s_tvalid = 1'b1;
      forever begin
        bit taken;
        #7;
        taken = (s_tready === 1'b1) && rst_n;
        @(posedge clk);
        #1;
        if (taken || abort_frame) break;
      end
      s_tvalid = 1'b0;
      if (abort_frame) begin
        abort_frame = 0;
        return;
      end
    end
  endtask

  task automatic drain();
    int guard = 0;
    while ((keys_out.size() != 0 || beats_out.size() != 0 || mid) && guard < 5000) begin
      step();
      guard++;
    end
    check(guard < 5000, "every key and beat left");
  endtask

  // First beat to key at the head, on an idle unit with outputs ready
  task automatic measure(input int index, input string name, output int cycles);
    int sink_saved = sink_percent;
    int pop_saved = pop_percent;
    int gap_saved = gap_percent;
    int keyed_before;
    drain();
    keyed_before = frames_keyed;
    sink_percent = 100;
    pop_percent = 0;
    gap_percent = 0;
    step(4);
    send_frame(index, 0);
    // The monitor sees the head at the first edge that could pop it
    while (!key_head_cycle.exists(keyed_before)) step();
    cycles = int'(key_head_cycle[keyed_before] - first_beat_cycle[index]);
    $display("%s: first edge that can pop the key is %0d cycles after the first beat's edge",
             name, cycles);
    sink_percent = sink_saved;
    pop_percent  = 100;
    step(2);
    pop_percent = pop_saved;
    gap_percent = gap_saved;
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // MAIN
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int count;
    int deep_cycles;
    int small_cycles;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    keep_faults = $test$plusargs("keep_faults");
    void'($urandom(seed));
    count = ka_key_make_frames(seed, RandomFrames);
    step(3);
    rst_n = 1'b1;
    step(2);

    measure(0, "deepest stack", deep_cycles);
    check(deep_cycles <= KeyBudget, $sformatf(
          "deepest stack keyed in %0d cycles, budget %0d", deep_cycles, KeyBudget));
    measure(1, "60-byte IPv4 TCP", small_cycles);

    fork
      begin
        for (int i = 2; i < count; i++) begin
          // Phases: free flow, a slow consumer that fills the FIFO, a slow sink
          case ((i / 100) % 4)
            0: begin
              gap_percent = 20; sink_percent = 80; pop_percent = 70;
            end
            1: begin
              gap_percent = 0; sink_percent = 100; pop_percent = 3;
            end
            2: begin
              gap_percent = 5; sink_percent = 25; pop_percent = 50;
            end
            default: begin
              gap_percent = 0; sink_percent = 100; pop_percent = 100;
            end
          endcase
          send_frame(i, 1);
        end
      end
      begin
        while (cyc < TimeoutCycles) step();
      end
    join_any
    check(cyc < TimeoutCycles, "frames sent before the time-out");
    pop_percent = 100;
    sink_percent = 100;
    drain();

    // Resets in mid-traffic, each with a frame offered from its first cycle
    // after the reset
    for (int r = 0; r < 6; r++) begin
      fork
        begin
          for (int i = 2; i < 60; i++) begin
            gap_percent = 5;
            sink_percent = 60;
            pop_percent = (r % 2) ? 5 : 60;
            send_frame(i, 1);
          end
        end
        begin
          step($urandom_range(30, 400));
          rst_n = 1'b0;
          abort_frame = 1;
          n_resets++;
          step($urandom_range(1, 4));
          rst_n = 1'b1;
        end
      join
      pop_percent = 100;
      sink_percent = 100;
      drain();
    end

    check(frames_keyed + n_lost == n_first, $sformatf(
          "%0d keys and %0d lost to resets for %0d frames accepted", frames_keyed, n_lost, n_first));
    check(n_first >= count + 6 * 58 - n_resets, $sformatf("%0d frames accepted", n_first));
    check(max_outstanding == AdmitLimit && admit_refusals > 0,
          $sformatf("admission limit reached (%0d outstanding, %0d refused cycles)",
                    max_outstanding, admit_refusals));
    check(kind_count[0] > 0 && kind_count[1] > 0 && kind_count[2] > 0, $sformatf(
          "frames of every kind (%0d IP, %0d NON_IP, %0d UNPARSED)", kind_count[0], kind_count[1],
          kind_count[2]));
    check(n_resets == 6 && n_lost > 0, $sformatf("%0d resets dropped %0d frames in flight", n_resets,
                                                 n_lost));
    if (keep_faults) check(n_faults > 100, $sformatf("%0d frames with a keep fault", n_faults));
    $display("acl_key: %0d passed, %0d failed, %0d frames (%0d IP, %0d NON_IP, %0d UNPARSED), %0d keep faults",
             n_pass, n_fail, count, kind_count[0], kind_count[1], kind_count[2], n_faults);
    $display("acl_key: %0d resets in traffic dropped %0d frames", n_resets, n_lost);
    $display("acl_key: first beat to key at the FIFO head, deepest stack %0d cycles, 60-byte IPv4 TCP %0d",
             deep_cycles, small_cycles);
    if (n_fail != 0) $fatal(1, "ACL key unit test failed");
    $finish;
  end

endmodule
