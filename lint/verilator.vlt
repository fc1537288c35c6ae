`verilator_config
// Package constants and types are shared by several units, so no single
// build uses all of them.
lint_off -rule UNUSEDPARAM -file "*/rtl/kt_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/kt_pol_pkg.sv"
// Assertions sample rst_ni in their disable condition, which Verilator counts
// as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET
// The macro's port view has no body, so its ports are neither driven nor used.
lint_off -file "*/syn/fakeram7_2048x39_bb.v"
// Macro tiles pad the word to a multiple of 39 bits. The pad bits of the read
// data are not used.
lint_off -rule UNUSEDSIGNAL -file "*/rtl/kt_ram_sp.sv" -match "*rdata_pad*"
// kt_top keys on the 11-bit set inside meta_o and leaves the parser's
// full-width set open.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/kt_top.sv" -match "*meta_set_o*"
// kt_top and the engine key on the parser's record and leave the ACL's full
// key open.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/kt_top.sv" -match "*key_*_o*"
lint_off -rule PINCONNECTEMPTY -file "*/rtl/kt_pol_join.sv" -match "*key_*_o*"
// Reads of these register files have no side effects, so the completer's read
// strobe is left open.
lint_off -rule PINCONNECTEMPTY -file "*/rtl/kt_regs.sv" -match "*rd_en_o*"
lint_off -rule PINCONNECTEMPTY -file "*/rtl/kt_pol_regs.sv" -match "*rd_en_o*"
