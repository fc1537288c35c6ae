[tasks]
base
step

[options]
base: mode bmc
base: depth 16
step: mode prove
step: depth 16
timeout 900

[engines]
base: smtbmc bitwuzla
step: smtbmc --induction bitwuzla

[script]
read_slang --no-synthesis-define -DKT_FORMAL --top kt_acl_formal kt_pkg.sv kt_acl_pkg.sv kt_ram_sp.sv kt_fifo.sv kt_acl_walk.sv kt_acl_match.sv kt_acl_out.sv kt_acl_formal.sv
prep -top kt_acl_formal
flatten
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
