+incdir+${KT_ROOT}/rtl
${KT_ROOT}/rtl/kt_pkg.sv
${KT_ROOT}/rtl/kt_pol_pkg.sv
${KT_ROOT}/rtl/kt_rst_sync.sv
${KT_ROOT}/rtl/kt_fifo.sv
${KT_ROOT}/rtl/kt_axis_slice.sv
${KT_ROOT}/rtl/kt_ram_sp.sv
${KT_ROOT}/rtl/kt_rx_crc.sv
${KT_ROOT}/rtl/kt_rx_window.sv
${KT_ROOT}/rtl/kt_rx_ext_walk.sv
${KT_ROOT}/rtl/kt_rx_key.sv
${KT_ROOT}/rtl/kt_rx_parser.sv
${KT_ROOT}/rtl/kt_mul.sv
${KT_ROOT}/rtl/kt_pol_join.sv
${KT_ROOT}/rtl/kt_pol_rate.sv
${KT_ROOT}/rtl/kt_pol_table.sv
${KT_ROOT}/rtl/kt_pol_meter.sv
${KT_ROOT}/rtl/kt_pol_choose.sv
${KT_ROOT}/rtl/kt_pol_pipe.sv
${KT_ROOT}/rtl/kt_pol_out.sv
${KT_ROOT}/rtl/kt_apb_completer.sv
${KT_ROOT}/rtl/kt_pol_regs.sv
${KT_ROOT}/rtl/kt_pol_top.sv
