`verilator_config
// Package constants and types are shared by several units, so no single
// build uses all of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/kt_pkg.sv"
// Assertions sample rst_ni in their disable condition, which Verilator counts
// as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET
// The macro's port view has no body, so its ports are neither driven nor used.
lint_off -file "*/syn/fakeram7_2048x39_bb.v"
// Macro tiles pad the word to a multiple of 39 bits. The pad bits of the read
// data are not used.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/kt_ram_sp.sv" -match "*rdata_pad*"
