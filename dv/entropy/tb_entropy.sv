// Unit testbench of kt_entropy against the bit-exact and floating-point models.
module tb;
  import kt_pkg::*;

  import "DPI-C" function void ent_model(
    input bit [KT_WIN_W-1:0] payload,
    input int pay_bytes,
    input int m_code,
    input int n,
    input int thr,
    output int value,
    output int invalid,
    output int low
  );
  import "DPI-C" function real ent_float(
    input bit [KT_WIN_W-1:0] payload,
    input int m_code,
    input int n
  );
  import "DPI-C" function int ent_table(input int index);
  import "DPI-C" function real ent_term_bound();
  import "DPI-C" function real ent_norm_bound();
  import "DPI-C" function int ent_peak_value();

  localparam real Target = 1.0 / 256.0;
  localparam real DocBound = 0.0015576;
  localparam int Sizes = 3;
  localparam int Counts = 5;  // n = 4 to 8

  typedef struct {
    longint cycle;
    int     value;
    int     invalid;
    int     low;
    real    exact;
    int     m_code;
    int     n;
    int     doc_value;
  } expect_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  kt_ent_req_t req;
  kt_ent_res_t res;
  int          doc_value;

  kt_entropy dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .res_o (res)
  );

  logic [ 9:0] table_index;
  logic [16:0] table_value;

  kt_entropy_table u_table (
      .index_i(table_index),
      .value_o(table_value)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // SCOREBOARD
  // ---------------------------------------------------------------------------
  expect_t pending         [    $];
  longint  cycle;
  int      errors;
  int      checked;
  int      checked_invalid;
  int      checked_low;
  int      doc_checked;
  real     worst           [Sizes] [Counts];
  int      samples         [Sizes] [Counts];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic int size_bits(int m_code);
    return m_code == 0 ? 64 : m_code == 1 ? 128 : 256;
  endfunction

  function automatic void check(expect_t exp);
    real err;
    checked++;
    if (exp.cycle + KT_ENT_LAT != cycle) begin
      fail($sformatf("result after %0d cycles", cycle - exp.cycle));
    end
    if (res.value !== 16'(exp.value) || res.invalid !== 1'(exp.invalid) || res.low !== 1'(exp.low)) begin
      fail($sformatf(
           "got value %h invalid %0d low %0d, model %h %0d %0d",
           res.value,
           res.invalid,
           res.low,
           exp.value,
           exp.invalid,
           exp.low
           ));
    end
    if (exp.doc_value >= 0 && res.value !== 16'(exp.doc_value)) begin
      fail($sformatf("documented example %h, got %h", exp.doc_value, res.value));
    end
    if (exp.doc_value >= 0) doc_checked++;
    if (exp.invalid != 0) begin
      checked_invalid++;
      return;
    end
    if (exp.low != 0) checked_low++;
    err = real'(exp.value) / 65536.0 - exp.exact;
    if (err < 0.0) err = -err;
    if (err > Target) begin
      fail($sformatf("error %g against the formula (m code %0d, n %0d)", err, exp.m_code, exp.n));
    end
    if (exp.m_code < Sizes && exp.n >= KT_ENT_N_MIN && exp.n <= KT_ENT_N_MAX) begin
      samples[exp.m_code][exp.n-KT_ENT_N_MIN]++;
      if (err > worst[exp.m_code][exp.n-KT_ENT_N_MIN]) worst[exp.m_code][exp.n-KT_ENT_N_MIN] = err;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      if (res.valid !== 1'b0) fail("result valid in reset");
    end else begin
      cycle++;
      if (res.valid === 1'b1) begin
        if (pending.size() == 0) fail("result without a request");
        else check(pending.pop_front());
      end else if (res.valid !== 1'b0) begin
        fail("result valid unknown");
      end else if (pending.size() != 0 && pending[0].cycle + KT_ENT_LAT <= cycle) begin
        fail("result missing");
        void'(pending.pop_front());
      end
      if (req.valid) begin
        expect_t exp;
        exp.cycle = cycle;
        ent_model(req.payload, int'(req.pay_bytes), int'(req.ent_m), int'(req.ent_n), int'(req.thr),
                  exp.value, exp.invalid, exp.low);
        exp.exact     = ent_float(req.payload, int'(req.ent_m), int'(req.ent_n));
        exp.m_code    = int'(req.ent_m);
        exp.n         = int'(req.ent_n);
        exp.doc_value = doc_value;
        pending.push_back(exp);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // Bits g[0], g[1], ... repeat the low `period` bits of `pattern`, first bit in bit 0
  function automatic logic [KT_WIN_W-1:0] periodic(logic [31:0] pattern, int period);
    logic [KT_WIN_W-1:0] window;
    for (int j = 0; j < KT_WIN_W; j++) window[KT_WIN_W-1-j] = pattern[j%period];
    return window;
  endfunction

  function automatic logic [KT_WIN_W-1:0] random_window(int kind);
    logic [KT_WIN_W-1:0] window;
    int density;
    int run;
    logic level;
    window = '0;
    case (kind)
      0: for (int w = 0; w < KT_WIN_W / 32; w++) window[w*32+:32] = $urandom();
      1: window = '0;
      2: window = '1;
      3: window = periodic($urandom(), $urandom_range(2, 16));
      4: begin
        density = $urandom_range(0, 256);
        for (int j = 0; j < KT_WIN_W; j++) window[j] = ($urandom_range(0, 255) < density);
      end
      5: begin
        for (int i = 0; i < $urandom_range(1, 3); i++) window[$urandom_range(0, KT_WIN_W-1)] = 1'b1;
        if ($urandom_range(0, 1) == 1) window = ~window;
      end
      6: begin
        level = 1'($urandom());
        run   = 0;
        for (int j = 0; j < KT_WIN_W; j++) begin
          if (run == 0) begin
            level = ~level;
            run   = $urandom_range(1, 40);
          end
          window[j] = level;
          run--;
        end
      end
      default: begin
        case ($urandom_range(
            0, 2
        ))
          0: window = periodic(32'b10, 2);
          1: window = periodic(32'b1100, 4);
          default: window = periodic(32'b11101000, 8);
        endcase
      end
    endcase
    return window;
  endfunction

  // Bytes at and beyond pay_bytes read zero, as the parser leaves them
  function automatic logic [KT_WIN_W-1:0] trim(logic [KT_WIN_W-1:0] window, int pay_bytes);
    for (int i = pay_bytes; i < KT_WIN_BYTES; i++) window[KT_WIN_W-1-8*i-:8] = '0;
    return window;
  endfunction

  // Stimulus changes on the falling edge, so both simulators sample it alike
  task automatic send(logic [KT_WIN_W-1:0] window, int pay_bytes, int m_code, int n, int thr,
                      int doc = -1);
    req.valid     = 1'b1;
    req.payload   = trim(window, pay_bytes);
    req.pay_bytes = KT_WIN_CNT_W'(pay_bytes);
    req.ent_m     = kt_ent_m_e'(m_code);
    req.ent_n     = KT_ENT_N_W'(n);
    req.thr       = KT_SAMPLE_W'(thr);
    doc_value     = doc;
    @(negedge clk);
    req.valid = 1'b0;
    doc_value = -1;
  endtask

  task automatic idle(int cycles);
    req.valid = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic drain();
    idle(KT_ENT_LAT + 2);
  endtask

  int thr_value;
  int model_value, model_invalid, model_low;
  int requests;
  int full_bytes;

  function automatic int pick_thr(logic [KT_WIN_W-1:0] window, int pay_bytes, int m_code, int n);
    int value, invalid, low;
    logic [KT_WIN_W-1:0] trimmed;
    trimmed = trim(window, pay_bytes);
    case ($urandom_range(
        0, 3
    ))
      0: return $urandom_range(0, 65535);
      1: return 0;
      default: begin
        ent_model(trimmed, pay_bytes, m_code, n, 0, value, invalid, low);
        return value + $urandom_range(0, 2) - 1;
      end
    endcase
  endfunction

  initial begin
    logic [KT_WIN_W-1:0] window;
    int m_code, n, pay_bytes;
    real term_bound, norm_bound;
    int peak;

    if (!$value$plusargs("requests=%d", requests)) requests = 20000;
    req       = '0;
    doc_value = -1;
    rst_n     = 1'b0;
    cycle     = 0;
    errors    = 0;
    for (int i = 0; i < Sizes; i++) begin
      for (int j = 0; j < Counts; j++) begin
        worst[i][j]   = 0.0;
        samples[i][j] = 0;
      end
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // TABLE AND BOUNDS
    for (int i = 0; i < 1024; i++) begin
      table_index = 10'(i);
      @(negedge clk);
      if (int'(table_value) != ent_table(i)) begin
        fail($sformatf("table entry %0d is %0d, formula %0d", i, table_value, ent_table(i)));
      end
    end
    term_bound = ent_term_bound();
    norm_bound = ent_norm_bound();
    $display("entropy bound: table %.7f, normalization %.7f, total %.7f (target %.7f)", term_bound,
             norm_bound, term_bound + norm_bound, Target);
    if (term_bound + norm_bound > DocBound) fail("error bound above the documented one");
    peak = ent_peak_value();
    $display("entropy largest value before saturation: 0x%h", peak);
    if (peak > 16'hFFFF) fail("a reachable sum normalizes above 0xFFFF");

    // DOCUMENTED EXAMPLES
    send('0, 32, 0, 4, 0, 16'h0000);
    send('1, 32, 0, 8, 0, 16'h0000);
    send(periodic(32'b10, 2), 32, 0, 4, 0, 16'h2492);
    send(periodic(32'b10, 2), 32, 0, 8, 0, 16'h0204);
    send(periodic(32'b1100, 4), 32, 0, 4, 0, 16'h6DB2);
    send(periodic(32'b1100, 4), 32, 0, 8, 0, 16'h060C);
    send(periodic(32'b11101000, 8), 32, 0, 4, 0, 16'hFFDE);
    send(periodic(32'b11101000, 8), 32, 0, 8, 0, 16'h7BD0);
    drain();

    // DIRECTED CASES AT EVERY SETTING
    for (m_code = 0; m_code < 4; m_code++) begin
      for (n = 0; n < 16; n++) begin
        full_bytes = size_bits(m_code) / 8;
        for (int kind = 0; kind < 8; kind++) begin
          window = random_window(kind);
          send(window, full_bytes, m_code, n, pick_thr(window, full_bytes, m_code, n));
        end
        send(random_window(0), full_bytes - 1, m_code, n, 16'hFFFF);
        send(random_window(2), 0, m_code, n, 16'hFFFF);
        send(random_window(0), 32, m_code, n, 0);
        send('1, 32, m_code, n, 16'hFFFF);
      end
    end
    drain();

    // RANDOM TRAFFIC WITH GAPS AND BURSTS
    for (int i = 0; i < requests; i++) begin
      window = random_window($urandom_range(0, 7));
      m_code = ($urandom_range(0, 19) == 0) ? 3 : $urandom_range(0, 2);
      n      = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 15) : $urandom_range(4, 8);
      case ($urandom_range(
          0, 5
      ))
        0: pay_bytes = size_bits(m_code) / 8 - 1;
        1: pay_bytes = $urandom_range(0, 32);
        default: pay_bytes = 32;
      endcase
      send(window, pay_bytes, m_code, n, pick_thr(window, pay_bytes, m_code, n));
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end

    // RESET IN MID-TRAFFIC
    for (int i = 0; i < 6; i++) send(random_window(0), 32, 2, 8, 16'h8000);
    rst_n = 1'b0;
    idle(2);
    rst_n = 1'b1;
    send(random_window(3), 32, 1, 6, 16'h8000);
    drain();

    // SUMMARY
    $display("entropy worst error against the formula (units of 2^-16):");
    $display("  m      n=4     n=5     n=6     n=7     n=8");
    for (int i = 0; i < Sizes; i++) begin
      $display("  %3d  %6.1f  %6.1f  %6.1f  %6.1f  %6.1f", size_bits(i), worst[i][0] * 65536.0,
               worst[i][1] * 65536.0, worst[i][2] * 65536.0, worst[i][3] * 65536.0,
               worst[i][4] * 65536.0);
      for (int j = 0; j < Counts; j++) begin
        if (samples[i][j] < 20)
          fail($sformatf("only %0d samples at m code %0d, n %0d", samples[i][j], i, j + 4));
      end
    end
    if (doc_checked != 8) fail($sformatf("%0d of 8 documented examples checked", doc_checked));
    if (checked_invalid == 0 || checked_low == 0) fail("no invalid or no low result checked");
    $display("entropy: %0d results checked (%0d invalid, %0d low)", checked, checked_invalid,
             checked_low);
    if (errors != 0) begin
      $display("%0d passed, %0d failed", 0, 1);
      $fatal(1, "entropy: %0d errors", errors);
    end
    $display("%0d passed, %0d failed", 1, 0);
    $finish;
  end

endmodule
