[tasks]
prove
reach_hit reach
reach_victim reach
reach_flush reach
reach_aged reach
reach_set reach

[options]
prove: mode prove
prove: depth 2
reach: mode bmc
reach: depth 24
reach: expect fail

[engines]
prove: smtbmc bitwuzla
reach: abc bmc3

[script]
prove: read_slang --no-synthesis-define -DKT_FORMAL --top kt_pipe_formal kt_pkg.sv kt_ram_sp.sv kt_flow_scanner.sv kt_flow_table.sv kt_update_pipe.sv kt_pipe_formal_alu.sv kt_pipe_formal.sv
reach: read_slang --no-synthesis-define -DKT_FORMAL -DKT_PIPE_NO_HELPERS -DKT_PIPE_REACH --top kt_pipe_formal kt_pkg.sv kt_ram_sp.sv kt_flow_scanner.sv kt_flow_table.sv kt_update_pipe.sv kt_pipe_formal_alu.sv kt_pipe_formal.sv
prep -top kt_pipe_formal
flatten
reach_hit: chformal -assert -remove t:$check c:*reach_hit_forwarded %d
reach_victim: chformal -assert -remove t:$check c:*reach_victim_forwarded %d
reach_flush: chformal -assert -remove t:$check c:*reach_flush_forwarded %d
reach_aged: chformal -assert -remove t:$check c:*reach_aged_out %d
reach_set: chformal -assert -remove t:$check c:*reach_set_forwarded %d
opt_clean

[files]
../rtl/kt_assert.svh
../rtl/kt_pkg.sv
../rtl/kt_ram_sp.sv
../rtl/kt_flow_scanner.sv
../rtl/kt_flow_table.sv
../rtl/kt_update_pipe.sv
kt_pipe_formal_alu.sv
kt_pipe_formal.sv
