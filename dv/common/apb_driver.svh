  // APB BUS AND CLOCK
  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic [11:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  always #5 clk = !clk;

  // Write accepted in the current access phase, applied to the model at the edge
  logic        pend_wr = 1'b0;
  logic [11:0] pend_addr;
  logic [31:0] pend_data;

  // APB DRIVER
  // The testbench provides check(), exp_err() and check_response()
  task automatic step(input int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Reads drive PWDATA from a counter, not $urandom, so that the random
  // stream of a test stays as it was
  int unsigned read_serial = 0;

  function automatic logic [31:0] read_pwdata(input int unsigned serial);
    return serial * 32'h9E37_79B9;
  endfunction

  // Called 1 ns after an edge, returns 1 ns after the edge that ends the access
  task automatic apb(input logic [11:0] a, input bit wr, input logic [31:0] d,
                     input logic [3:0] strb, output logic [31:0] rd, output bit err);
    if (wr) apb_phases(a, wr, d, strb, d, d, rd, err);
    else begin
      read_serial += 2;
      apb_phases(a, wr, d, strb, read_pwdata(read_serial), read_pwdata(read_serial + 1), rd, err);
    end
  endtask

  // Read that drives PWDATA with one value in the setup phase and another in
  // the access phase, as APB4 allows for reads
  task automatic apb_read_pwdata(input logic [11:0] a, input logic [31:0] setup_pwdata,
                                 input logic [31:0] access_pwdata, output logic [31:0] rd,
                                 output bit err);
    apb_phases(a, 1'b0, '0, 4'h0, setup_pwdata, access_pwdata, rd, err);
  endtask

  task automatic apb_phases(input logic [11:0] a, input bit wr, input logic [31:0] d,
                            input logic [3:0] strb, input logic [31:0] setup_pwdata,
                            input logic [31:0] access_pwdata, output logic [31:0] rd,
                            output bit err);
    bit e_err;
    paddr   = a;
    pwrite  = wr;
    pwdata  = setup_pwdata;
    pstrb   = wr ? strb : 4'h0;
    psel    = 1'b1;
    penable = 1'b0;
    step();
    penable = 1'b1;
    pwdata  = access_pwdata;
    forever begin
      #7;
      if (pready === 1'b1) break;
      @(posedge clk);
      #1;

      // read wait state
      if (!wr) pwdata = read_pwdata(~pwdata);
    end

    e_err = exp_err(a, wr, d, strb);
    rd    = prdata;
    err   = pslverr;
    check(pslverr === e_err, $sformatf("pslverr %0b for %s 0x%03h data 0x%08h strb %h", pslverr,
                                       wr ? "write" : "read", a, d, strb));
    check_response(a, wr, d, strb, e_err);
    if (wr && !e_err) begin
      pend_wr   = 1'b1;
      pend_addr = a;
      pend_data = d;
    end
    step();
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic rd(input logic [11:0] a, output logic [31:0] data);
    bit err;
    apb(a, 1'b0, '0, 4'h0, data, err);
  endtask

  task automatic wr(input logic [11:0] a, input logic [31:0] d, input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(a, 1'b1, d, strb, unused, err);
  endtask

  // Directed forms that also compare with a value stated in the test
  task automatic rd_is(input logic [11:0] a, input logic [31:0] expect_value);
    logic [31:0] data;
    bit err;
    apb(a, 1'b0, '0, 4'h0, data, err);
    check(!err && data === expect_value, $sformatf(
          "read 0x%03h = 0x%08h, stated 0x%08h", a, data, expect_value));
  endtask

  task automatic wr_is(input logic [11:0] a, input logic [31:0] d, input bit expect_err,
                       input logic [3:0] strb = 4'hF);
    logic [31:0] data;
    bit err;
    apb(a, 1'b1, d, strb, data, err);
    check(err == expect_err, $sformatf(
          "write 0x%03h 0x%08h strb %h: pslverr %0b, stated %0b", a, d, strb, err, expect_err));
  endtask

  task automatic reset_block(input int cycles = 3);
    rst_n = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask
