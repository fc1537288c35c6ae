[tasks]
base
step
reach_hit reach
reach_deep_hit reach
reach_two_generations reach
reach_old_write reach
reach_commit_after_row reach

[options]
base: mode bmc
base: depth 16
step: mode prove
step: depth 16
reach: mode bmc
reach: depth 30
reach: expect fail

[engines]
base: abc bmc3
step: smtbmc --induction bitwuzla
reach: smtbmc bitwuzla

[script]
base: read_slang --no-synthesis-define -DKT_FORMAL --top kt_acl_formal kt_pkg.sv kt_acl_pkg.sv kt_ram_sp.sv kt_fifo.sv kt_acl_walk.sv kt_acl_match.sv kt_acl_out.sv kt_acl_formal.sv
step: read_slang --no-synthesis-define -DKT_FORMAL --top kt_acl_formal kt_pkg.sv kt_acl_pkg.sv kt_ram_sp.sv kt_fifo.sv kt_acl_walk.sv kt_acl_match.sv kt_acl_out.sv kt_acl_formal.sv
reach: read_slang --no-synthesis-define -DKT_FORMAL -DKT_ACL_NO_HELPERS -DKT_ACL_REACH --top kt_acl_formal kt_pkg.sv kt_acl_pkg.sv kt_ram_sp.sv kt_fifo.sv kt_acl_walk.sv kt_acl_match.sv kt_acl_out.sv kt_acl_formal.sv
prep -top kt_acl_formal
flatten
reach_hit: chformal -assert -remove t:$check c:*reach_hit %d
reach_deep_hit: chformal -assert -remove t:$check c:*reach_deep_hit %d
reach_two_generations: chformal -assert -remove t:$check c:*reach_two_generations %d
reach_old_write: chformal -assert -remove t:$check c:*reach_old_write %d
reach_commit_after_row: chformal -assert -remove t:$check c:*reach_commit_after_row %d
opt_clean

[files]
../rtl/kt_assert.svh
../rtl/kt_pkg.sv
../rtl/kt_acl_pkg.sv
../rtl/kt_ram_sp.sv
../rtl/kt_fifo.sv
../rtl/kt_acl_walk.sv
../rtl/kt_acl_match.sv
../rtl/kt_acl_out.sv
kt_acl_formal.sv
