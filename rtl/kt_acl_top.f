+incdir+${KT_ROOT}/rtl
${KT_ROOT}/rtl/kt_pkg.sv
${KT_ROOT}/rtl/kt_acl_pkg.sv
${KT_ROOT}/rtl/kt_rst_sync.sv
${KT_ROOT}/rtl/kt_fifo.sv
${KT_ROOT}/rtl/kt_axis_slice.sv
${KT_ROOT}/rtl/kt_ram_sp.sv
${KT_ROOT}/rtl/kt_apb_completer.sv
${KT_ROOT}/rtl/kt_rx_crc.sv
${KT_ROOT}/rtl/kt_rx_window.sv
${KT_ROOT}/rtl/kt_rx_ext_walk.sv
${KT_ROOT}/rtl/kt_rx_key.sv
${KT_ROOT}/rtl/kt_rx_parser.sv
${KT_ROOT}/rtl/kt_acl_key.sv
${KT_ROOT}/rtl/kt_acl_walk.sv
${KT_ROOT}/rtl/kt_acl_match.sv
${KT_ROOT}/rtl/kt_acl_out.sv
${KT_ROOT}/rtl/kt_acl_regs.sv
${KT_ROOT}/rtl/kt_acl_top.sv
