// Cover points of the register file: each PSLVERR case, commits and the first access after reset.
`include "kt_assert.svh"

module kt_cover_regs (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        access_i,
    input logic        write_i,
    input logic [11:0] addr_i,
    input logic [ 3:0] strb_i,
    input logic        mapped_i,
    input logic        read_only_i,
    input logic        sel_ctrl_i,
    input logic        ctrl_bad_i,
    input logic        sel_tscale_i,
    input logic [ 4:0] tscale_i,
    input logic        tscale_locked_i,
    input logic        sel_cmd_i,
    input logic        flush_bit_i,
    input logic        commit_bit_i,
    input logic        flush_busy_i,
    input logic        shadow_busy_i,
    input logic        active_busy_i,
    input logic        sel_node_i,
    input logic        commit_i,
    input logic        first_beat_i,
    input logic        slverr_i
);

  localparam logic [11:0] NodeEnd = 12'h7FC;
  localparam logic [4:0] TscaleMax = 5'd20;

  logic write;

  assign write = access_i && write_i;

  // PSLVERR CASES
  `KT_COVER(err_unmapped, access_i && slverr_i && !mapped_i && addr_i[1:0] == '0 && addr_i != NodeEnd)
  `KT_COVER(err_node_end, access_i && addr_i == NodeEnd)
  `KT_COVER(err_unaligned, access_i && addr_i[1:0] != '0)
  `KT_COVER(err_read_only, write && mapped_i && read_only_i)
  `KT_COVER(err_strobes, write && mapped_i && !read_only_i && strb_i != 4'hF)
  `KT_COVER(err_ctrl_range, write && sel_ctrl_i && ctrl_bad_i)
  `KT_COVER(err_tscale_range, write && sel_tscale_i && tscale_i > TscaleMax)
  `KT_COVER(err_tscale_busy, write && sel_tscale_i && tscale_i <= TscaleMax && tscale_locked_i)
  `KT_COVER(err_flush_busy, write && sel_cmd_i && flush_bit_i && flush_busy_i)
  `KT_COVER(err_commit_busy, write && sel_cmd_i && commit_bit_i && shadow_busy_i)
  `KT_COVER(err_node_busy, write && sel_node_i && shadow_busy_i)
  `KT_COVER(read_error_free, access_i && !write_i && mapped_i && !slverr_i)

  // COMMITS
  `KT_COVER(commit_active_busy, commit_i && active_busy_i)
  `KT_COVER(commit_first_beat, commit_i && first_beat_i)

  // Access phase in the first cycle out of reset
  logic rst_q;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
  end

  `KT_COVER(access_after_reset, access_i && !rst_q)

endmodule
