// Self-checking testbench of the feature ALU against the bit-exact C++ model.
module tb_alu;
  import kt_pkg::*;

  import "DPI-C" function void alu_model_apply(
    input int kind,
    input longint len_mean,
    input int len_var,
    input longint iat_mean,
    input int iat_var,
    input int len,
    input int iat,
    input int count,
    input int wexp,
    output longint new_len_mean,
    output int new_len_var,
    output longint new_iat_mean,
    output int new_iat_var
  );
  import "DPI-C" function void alu_model_reset();
  import "DPI-C" function int alu_model_mean_code(input longint mean);
  import "DPI-C" function int alu_model_var_code(input int var_word);

  localparam int Entries = 16;
  localparam int Never = -1000;
  localparam int Scenarios = 8;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  kt_alu_op_t op;
  kt_stats_t stats;
  kt_alu_res_t res;

  kt_feature_alu u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .op_i   (op),
      .stats_i(stats),
      .res_o  (res)
  );

  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // FLOW TABLE OF THE TESTBENCH
  // ---------------------------------------------------------------------------
  // state[e] is the serial state after the newest op issued on entry e, and
  // last_slot[e] the slot of that op while it still forwards.
  kt_stats_t state[Entries];
  int count[Entries];
  int last_slot[Entries];
  int slot_no = 0;
  longint cycle = 0;

  typedef struct {
    longint    cycle;
    kt_stats_t prior;
    kt_stats_t stats;
    string     scenario;
  } expect_t;

  expect_t expected[$];
  int checks = 0;
  int errors = 0;
  int fwd_seen[KT_FWD_MAX+1];
  int kind_seen[3];
  string scenario = "reset";
  string failed_scenarios[$];

  // The largest encoding, (63, 0xFFFFF), lies above every variance that
  // updates can reach, so it is drawn one unit lower
  function automatic kt_var_t reachable(kt_var_t v);
    if (v.exp == '1 && v.man == '1) begin
      v.man = v.man - 1'b1;
    end
    return v;
  endfunction

  function automatic kt_var_t random_var();
    kt_var_t v;
    int pick = $urandom_range(0, 9);
    v.exp = KT_VAR_EXP_W'($urandom_range(0, 63));
    v.man = KT_VAR_MAN_W'($urandom) | (KT_VAR_MAN_W'(1) << (KT_VAR_MAN_W - 1));
    if (v.exp == 0 || pick == 0) begin
      v.exp = '0;
      v.man[KT_VAR_MAN_W-1] = 1'b0;
    end
    if (pick == 1) begin
      v = '0;
    end
    if (pick == 2) begin
      v = '{exp: '1, man: '1};
    end
    return reachable(v);
  endfunction

  function automatic kt_stats_t random_stats();
    kt_stats_t s;
    s.len_mean = {$urandom, $urandom} % (64'd1 << KT_MEAN_W);
    s.iat_mean = {$urandom, $urandom} % (64'd1 << KT_MEAN_W);
    s.len_var  = random_var();
    s.iat_var  = random_var();
    return s;
  endfunction

  function automatic kt_stats_t model(kt_alu_kind_e kind, kt_stats_t prior, int len, int iat,
                                      int count_before, int wexp);
    longint len_mean, iat_mean;
    int len_var, iat_var;
    kt_stats_t next;
    alu_model_apply(int'(kind), longint'(prior.len_mean), int'(prior.len_var),
                    longint'(prior.iat_mean), int'(prior.iat_var), len, iat, count_before, wexp,
                    len_mean, len_var, iat_mean, iat_var);
    next.len_mean = len_mean[KT_MEAN_W-1:0];
    next.len_var  = len_var[KT_VAR_W-1:0];
    next.iat_mean = iat_mean[KT_MEAN_W-1:0];
    next.iat_var  = iat_var[KT_VAR_W-1:0];
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic junk();
    op = kt_alu_op_t'({$urandom, $urandom, $urandom});
    op.valid = 1'b0;
    stats = kt_stats_t'({$urandom, $urandom, $urandom, $urandom});
  endtask

  // One slot: an op on entry (or none for entry < 0), then two idle cycles
  task automatic issue(int entry, kt_alu_kind_e kind, int len, int iat, int wexp, bit evict = 1'b0,
                       bit now = 1'b0);
    kt_stats_t prior, next;
    int d;
    if (!now) begin
      @(negedge clk);
    end
    junk();
    if (entry >= 0) begin
      d = slot_no - last_slot[entry];
      op.valid = 1'b1;
      op.kind  = kind;
      op.len   = KT_SAMPLE_W'(len);
      op.iat   = KT_SAMPLE_W'(iat);
      op.count = KT_CNT_W'(count[entry]);
      op.wexp  = KT_WEXP_W'(wexp);
      prior    = state[entry];
      if (d <= KT_FWD_MAX) begin
        op.fwd = KT_FWD_W'(d);
      end else begin
        op.fwd = '0;
        stats  = state[entry];
      end
      fwd_seen[op.fwd]++;
      kind_seen[kind]++;
      next = model(kind, prior, len, iat, count[entry], wexp);
      expected.push_back('{cycle, prior, next, scenario});
      state[entry] = next;
      last_slot[entry] = slot_no;
      if (kind == ALU_INIT) begin
        count[entry] = 1;
      end else if (kind == ALU_UPDATE && count[entry] < 'hFFFF) begin
        count[entry]++;
      end
      // An evicted entry no longer forwards, and its stored state is unknown
      if (evict) begin
        last_slot[entry] = Never;
        state[entry] = random_stats();
      end
    end
    slot_no++;
    @(negedge clk);
    junk();
    @(negedge clk);
    junk();
  endtask

  task automatic idle_slot();
    issue(-1, ALU_PASS, 0, 0, 8);
  endtask

  task automatic new_flow(int entry, int len, int wexp);
    issue(entry, ALU_INIT, len, 0, wexp);
  endtask

  function automatic int random_k();
    return ($urandom_range(0, 19) == 0) ? $urandom_range(0, 15) : $urandom_range(8, 12);
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKER
  // ---------------------------------------------------------------------------
  function automatic void mismatch(string what, string detail);
    errors++;
    if (failed_scenarios.size() == 0 || failed_scenarios[$] != scenario) begin
      failed_scenarios.push_back(scenario);
    end
    $error("%s: %s %s", scenario, what, detail);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n && cycle > 0 && res.valid !== 1'b0) begin
      mismatch("result", "valid in reset");
    end
    if (rst_n && res.valid) begin
      expect_t e;
      if (expected.size() == 0) begin
        mismatch("result", "without an op");
      end else begin
        e = expected.pop_front();
        checks++;
        if (cycle - e.cycle != KT_ALU_LAT) begin
          mismatch("latency", $sformatf("%0d cycles", cycle - e.cycle));
        end
        if (res.stats !== e.stats) begin
          mismatch("stats", $sformatf("got %h want %h (prior %h)", res.stats, e.stats, e.prior));
        end
        if (res.prior !== e.prior) begin
          mismatch("prior", $sformatf("got %h want %h", res.prior, e.prior));
        end
        if (res.len_mean_code !== KT_SAMPLE_W'(alu_model_mean_code(
                longint'(e.stats.len_mean)
            )) || res.iat_mean_code !== KT_SAMPLE_W'(alu_model_mean_code(
                longint'(e.stats.iat_mean)
            )) || res.len_var_code !== KT_SAMPLE_W'(alu_model_var_code(
                int'(e.stats.len_var)
            )) || res.iat_var_code !== KT_SAMPLE_W'(alu_model_var_code(
                int'(e.stats.iat_var)
            ))) begin
          mismatch("codes", $sformatf(
                   "got %h %h %h %h",
                   res.len_mean_code,
                   res.len_var_code,
                   res.iat_mean_code,
                   res.iat_var_code
                   ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SCENARIOS
  // ---------------------------------------------------------------------------
  task automatic reset_table();
    for (int e = 0; e < Entries; e++) begin
      state[e] = random_stats();
      count[e] = 0;
      last_slot[e] = Never;
    end
  endtask

  // Every op in the exact phase, one per slot, with the forwarding distance
  // set by how many entries take turns (1 to 6) or by random choice
  task automatic full_rate_new_flows(int slots);
    scenario = "full rate, new flows";
    for (int n = 0; n < slots; n++) begin
      int group = 1 + (n / 40) % 7;
      int entry = (group == 7) ? $urandom_range(0, Entries - 1) : n % group;
      int wexp = $urandom_range(8, 12);
      if (count[entry] == 0 || count[entry] > 200 || $urandom_range(0, 60) == 0) begin
        new_flow(entry, $urandom, wexp);
      end else begin
        int len = ($urandom_range(0, 1) == 1) ? $urandom_range(64, 98) : $urandom;
        int iat = ($urandom_range(0, 1) == 1) ? $urandom_range(5, 8) : $urandom;
        issue(entry, ALU_UPDATE, len, iat, wexp);
      end
    end
  endtask

  // Entries from random states, counts around the switch, k changing per op,
  // pass ops, evictions and empty slots
  task automatic random_states(int slots);
    scenario = "random states";
    for (int e = 0; e < Entries; e++) begin
      count[e] = (1 << $urandom_range(8, 12)) + $urandom_range(0, 6) - 3;
    end
    for (int n = 0; n < slots; n++) begin
      int entry = $urandom_range(0, 5);
      int pick = $urandom_range(0, 99);
      int len = ($urandom_range(0, 3) == 0) ? state[entry].len_mean[KT_MEAN_W-1-:16] : $urandom;
      int iat = ($urandom_range(0, 3) == 0) ? state[entry].iat_mean[KT_MEAN_W-1-:16] : $urandom;
      if (pick < 15) begin
        idle_slot();
      end else if (pick < 22) begin
        issue(entry, ALU_PASS, $urandom, $urandom, random_k(), $urandom_range(0, 1));
      end else if (pick < 25) begin
        new_flow(entry, $urandom, random_k());
      end else begin
        if (count[entry] == 0 || $urandom_range(0, 30) == 0) begin
          count[entry] = (1 << $urandom_range(8, 12)) + $urandom_range(0, 6) - 3;
        end
        issue(entry, ALU_UPDATE, len, iat, random_k());
      end
    end
  endtask

  // Variances near the bottom of the range (denormals and the clamped
  // normalization) and near the top, with deltas of a few units of the
  // mean's last place or of the full sample range
  task automatic range_ends(int slots);
    scenario = "range ends";
    for (int n = 0; n < slots; n++) begin
      int entry = $urandom_range(0, 2);
      bit top = $urandom_range(0, 1);
      int x = top ? (($urandom_range(0, 1) == 1) ? 'hFFFF : 0) : $urandom_range(0, 'hFFFF);
      if ($urandom_range(0, 3) != 0) begin
        kt_stats_t s = random_stats();
        longint offset = longint'($urandom_range(0, 16)) - 8;
        s.len_mean = top ? (x == 0 ? KT_MEAN_W'('1) : '0) : KT_MEAN_W'((longint'(x) << 17) + offset);
        s.iat_mean = top ? (x == 0 ? KT_MEAN_W'('1) : '0) : KT_MEAN_W'((longint'(x) << 17) - offset);
        s.len_var.exp = top ? KT_VAR_EXP_W'($urandom_range(58, 63)) :
            KT_VAR_EXP_W'($urandom_range(0, 4));
        s.iat_var.exp = top ? KT_VAR_EXP_W'($urandom_range(58, 63)) :
            KT_VAR_EXP_W'($urandom_range(0, 4));
        s.len_var.man[KT_VAR_MAN_W-1] = (s.len_var.exp != 0);
        s.iat_var.man[KT_VAR_MAN_W-1] = (s.iat_var.exp != 0);
        if ($urandom_range(0, 3) == 0) begin
          s.len_var.man = s.len_var.exp != 0 ? '1 : KT_VAR_MAN_W'($urandom_range(0, 3));
        end
        s.len_var = reachable(s.len_var);
        s.iat_var = reachable(s.iat_var);
        state[entry] = s;
        last_slot[entry] = Never;
        count[entry] = $urandom_range(1, 6000);
      end
      issue(entry, ALU_UPDATE, x, top ? x : x + $urandom_range(0, 1), random_k());
    end
  endtask

  // Reset with ops in flight: their results are lost, and the next op starts
  // from stats_i
  task automatic reset_in_traffic(int rounds);
    scenario = "reset in traffic";
    for (int r = 0; r < rounds; r++) begin
      int busy = $urandom_range(1, 8);
      for (int n = 0; n < busy; n++) begin
        int entry = $urandom_range(0, 2);
        if (count[entry] == 0) begin
          new_flow(entry, $urandom, 8);
        end else begin
          issue(entry, ALU_UPDATE, $urandom, $urandom, random_k());
        end
      end
      repeat ($urandom_range(0, 2)) @(negedge clk);
      rst_n = 1'b0;
      alu_model_reset();
      repeat ($urandom_range(1, 4)) @(negedge clk);
      expected.delete();
      for (int e = 0; e < Entries; e++) begin
        last_slot[e] = Never;
      end
      rst_n = 1'b1;
      // The first op comes in the first cycle after reset or a little later,
      // so the slot phase has to follow the ops
      repeat ($urandom_range(0, 2)) @(negedge clk);
      issue(0, count[0] == 0 ? ALU_INIT : ALU_UPDATE, $urandom, $urandom, random_k(), 1'b0, 1'b1);
    end
  endtask

  // Every count of the exact phase, so every reciprocal the table gives
  task automatic reciprocal_sweep();
    scenario = "reciprocal sweep";
    for (int p = 0; p <= 4097; p++) begin
      count[0] = p;
      state[0] = random_stats();
      last_slot[0] = Never;
      issue(0, ALU_UPDATE, $urandom, $urandom, 12);
    end
  endtask

  task automatic saturation(int slots);
    scenario = "count saturation";
    for (int e = 0; e < 3; e++) begin
      count[e] = 'hFFFD;
    end
    for (int n = 0; n < slots; n++) begin
      issue(n % 3, ALU_UPDATE, $urandom, $urandom, random_k());
    end
    for (int e = 0; e < 3; e++) begin
      if (count[e] != 'hFFFF) begin
        mismatch("count", "did not saturate in the testbench");
      end
    end
  endtask

  // Constant samples give a variance of exactly zero and the sample as mean
  task automatic constant_flows(int packets);
    int len[3] = '{1500, 64, 65535};
    int iat[3] = '{120, 7, 0};
    scenario = "constant flows";
    for (int e = 0; e < 3; e++) begin
      new_flow(e, len[e], 8 + 2 * e);
    end
    for (int n = 0; n < packets; n++) begin
      for (int e = 0; e < 3; e++) begin
        issue(e, ALU_UPDATE, len[e], iat[e], 8 + 2 * e);
      end
    end
    for (int e = 0; e < 3; e++) begin
      if (state[e].len_var != '0 || state[e].iat_var != '0
          || state[e].len_mean != KT_MEAN_W'(len[e]) << KT_MEAN_FRAC_W
          || state[e].iat_mean != KT_MEAN_W'(iat[e]) << KT_MEAN_FRAC_W) begin
        mismatch("constant flow", $sformatf("entry %0d %h", e, state[e]));
      end
    end
  endtask

  // Four flows of 4,096 packets interleaved, so each op forwards from d = 4
  task automatic long_flows();
    scenario = "long flows";
    for (int e = 0; e < 4; e++) begin
      new_flow(e, 1000, 8 + e);
    end
    for (int n = 1; n < 4096; n++) begin
      issue(0, ALU_UPDATE, $urandom_range(64, 98), $urandom_range(0, 65535), 8);
      issue(1, ALU_UPDATE, (n % 2) ? 1000 : 1010, (n % 3 == 1) ? 6 : 7, 11);
      issue(2, ALU_UPDATE, 46, 6 + ($urandom_range(0, 3) == 0), 10);
      issue(3, ALU_UPDATE, $urandom, ($urandom_range(0, 299) == 0) ? 50000 : 10, 12);
    end
  endtask

  initial begin
    int seed;
    int passed;
    int errors_before;
    seed   = 1;
    passed = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("tb_alu: seed %0d", seed);
    end
    void'($urandom(seed));
    alu_model_reset();
    junk();
    reset_table();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    for (int t = 0; t < Scenarios; t++) begin
      errors_before = errors;
      reset_table();
      case (t)
        0: full_rate_new_flows(3000);
        1: random_states(3000);
        2: reciprocal_sweep();
        3: saturation(60);
        4: constant_flows(300);
        5: range_ends(4000);
        6: reset_in_traffic(60);
        default: long_flows();
      endcase
      repeat (KT_ALU_LAT + 4) idle_slot();
      if (errors == errors_before) begin
        passed++;
      end
      $display("tb_alu: %s: %s", scenario, (errors == errors_before) ? "ok" : "FAILED");
    end

    if (expected.size() != 0) begin
      mismatch("results", $sformatf("%0d ops without a result", expected.size()));
    end
    $display("tb_alu: %0d results checked, fwd 0..5 used %p, kinds %p", checks, fwd_seen,
             kind_seen);
    $display("%0d passed, %0d failed", passed, Scenarios - passed);
    if (errors != 0) begin
      $fatal(1, "tb_alu: %0d errors", errors);
    end
    $finish;
  end

endmodule
