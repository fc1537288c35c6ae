  // SIGNALS BOTH BLOCKS HAVE
  logic         clk;
  logic         rst_n;
  logic [ 63:0] time_ns;
  logic [255:0] s_tdata;
  logic [ 31:0] s_tkeep;
  logic [  1:0] s_tuser;
  logic         s_tlast;
  logic         s_tvalid;
  logic         s_tready;
  logic [255:0] pkt_tdata;
  logic [ 31:0] pkt_tkeep;
  logic [  1:0] pkt_tuser;
  logic         pkt_tlast;
  logic         pkt_tvalid;
  logic         pkt_tready;
  logic [ 11:0] paddr;
  logic         psel;
  logic         penable;
  logic         pwrite;
  logic [ 31:0] pwdata;
  logic [  3:0] pstrb;
  logic [  2:0] pprot;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;

  // Data and address inputs stay unknown while their valid or select is low,
  // as the protocols allow.
  initial begin
    rst_n = 1'b0;
    s_tvalid = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pkt_tready = 1'b1;
    time_ns = 64'd1000;
    s_tdata = 'x;
    s_tkeep = 'x;
    s_tuser = 'x;
    s_tlast = 1'bx;
    paddr = 'x;
    pwrite = 1'bx;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  end
