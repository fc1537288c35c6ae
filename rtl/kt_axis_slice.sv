// Full-throughput AXI4-Stream register slice (two entries, registered ready).
`include "kt_assert.svh"

module kt_axis_slice #(
  parameter int unsigned Width = 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Width-1:0] s_data_i,
  input  logic             s_valid_i,
  output logic             s_ready_o,
  output logic [Width-1:0] m_data_o,
  output logic             m_valid_o,
  input  logic             m_ready_i
);

  logic [Width-1:0] main_q, skid_q;
  logic main_valid_q, skid_valid_q;
  logic s_fire, m_fire;

  assign s_ready_o = !skid_valid_q;
  assign s_fire    = s_valid_i && s_ready_o;
  assign m_fire    = m_valid_o && m_ready_i;

  // CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (m_fire || !main_valid_q) begin
        main_valid_q <= skid_valid_q || s_fire;
        skid_valid_q <= 1'b0;
      end else if (s_fire) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // DATA
  always_ff @(posedge clk_i) begin
    if (m_fire || !main_valid_q) begin
      main_q <= skid_valid_q ? skid_q : s_data_i;
    end
    if (s_fire && main_valid_q && !m_fire) begin
      skid_q <= s_data_i;
    end
  end

  assign m_data_o  = main_q;
  assign m_valid_o = main_valid_q;

  // ASSERTIONS
  `KT_ASSERT(out_hold, m_valid_o && !m_ready_i |=> m_valid_o && $stable(m_data_o))
  `KT_ASSERT_ALWAYS(skid_needs_main, !skid_valid_q || main_valid_q)

endmodule
