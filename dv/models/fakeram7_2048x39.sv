// Simulation model of the 2048x39 single-port SRAM macro.
module fakeram7_2048x39 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [10:0] addr_in,
  input  logic [38:0] wd_in,
  output logic [38:0] rd_out
);

  localparam int unsigned Depth = 2048;
  localparam int unsigned Width = 39;

  logic [Width-1:0] mem[Depth];

  // An unknown enable or address corrupts the read word, and an unknown write
  // enable the addressed word too, so that a four-state run shows the fault.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in)) begin
      rd_out <= 'x;
    end else if (ce_in) begin
      if ($isunknown(addr_in)) begin
        rd_out <= 'x;
      end else begin
        rd_out <= mem[addr_in];
        if ($isunknown(we_in)) begin
          mem[addr_in] <= 'x;
        end else if (we_in) begin
          mem[addr_in] <= wd_in;
        end
      end
    end
  end

endmodule
