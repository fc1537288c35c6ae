[tasks]
prove
serial
reach_hit reach
reach_shared reach
reach_scrub reach
reach_pace reach
reach_scrub_met reach

[options]
prove: mode prove
prove: depth 10
serial: mode prove
serial: depth 7
reach: mode bmc
reach: depth 22
reach_shared: depth 28
reach: expect fail

[engines]
prove: smtbmc bitwuzla
serial: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
prove: read_slang --no-synthesis-define -DKT_FORMAL --top kt_pol_pipe_formal kt_pkg.sv kt_pol_pkg.sv kt_ram_sp.sv kt_pol_meter.sv kt_pol_choose.sv kt_pol_table.sv kt_pol_pipe.sv kt_pol_pipe_formal.sv
serial: read_slang --no-synthesis-define -DKT_FORMAL --top kt_pol_pipe_formal kt_pkg.sv kt_pol_pkg.sv kt_ram_sp.sv kt_pol_meter.sv kt_pol_choose.sv kt_pol_table.sv kt_pol_pipe.sv kt_pol_pipe_formal.sv
reach: read_slang --no-synthesis-define -DKT_FORMAL -DKT_POL_NO_HELPERS -DKT_POL_REACH --top kt_pol_pipe_formal kt_pkg.sv kt_pol_pkg.sv kt_ram_sp.sv kt_pol_meter.sv kt_pol_choose.sv kt_pol_table.sv kt_pol_pipe.sv kt_pol_pipe_formal.sv
prep -top kt_pol_pipe_formal
flatten
prove: chformal -assert -remove c:*result_serial c:*table_serial c:*pairs_serial c:*unscrubbed_outcome c:*h_view c:*h_op1_rec c:*h_result c:*scrub_limit c:*scrubbed_idle c:*h_ghost_*
serial: chformal -assert -remove c:*unscrubbed_outcome c:*scrub_limit c:*scrubbed_idle c:*h_ghost_*
reach_hit: chformal -assert -remove t:$check c:*reach_hit_bypassed %d
reach_shared: chformal -assert -remove t:$check c:*reach_shared_full %d
reach_scrub: chformal -assert -remove t:$check c:*reach_scrub_way %d
reach_pace: chformal -assert -remove t:$check c:*reach_pace_drop %d
reach_scrub_met: chformal -assert -remove t:$check c:*reach_scrub_met %d
opt_clean

[files]
../rtl/kt_assert.svh
../rtl/kt_pkg.sv
../rtl/kt_pol_pkg.sv
../rtl/kt_ram_sp.sv
../rtl/kt_pol_meter.sv
../rtl/kt_pol_choose.sv
../rtl/kt_pol_table.sv
../rtl/kt_pol_pipe.sv
kt_pol_rules.svh
kt_pol_pipe_formal.sv
