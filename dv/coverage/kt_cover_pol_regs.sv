// Cover points of the policer register file: each PSLVERR case.
`include "kt_assert.svh"

module kt_cover_pol_regs (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        access_i,
    input logic        write_i,
    input logic [ 1:0] addr_low_i,
    input logic [ 3:0] strb_i,
    input logic        mapped_i,
    input logic        read_only_i,
    input logic        sel_prof_tol_i,
    input logic        range_err_i,
    input logic        slverr_i
);

  logic write;

  assign write = access_i && write_i;

  `KT_COVER(err_unmapped, access_i && slverr_i && !mapped_i && addr_low_i == '0)
  `KT_COVER(err_unaligned, access_i && addr_low_i != '0)
  `KT_COVER(err_read_only, write && mapped_i && read_only_i)
  `KT_COVER(err_strobes, write && mapped_i && !read_only_i && strb_i != 4'hF)
  `KT_COVER(err_profile_range, write && sel_prof_tol_i && strb_i == 4'hF && range_err_i)
  `KT_COVER(profile_commit, write && sel_prof_tol_i && !slverr_i)

endmodule
