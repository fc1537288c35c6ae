+incdir+${KT_ROOT}/rtl
${KT_ROOT}/rtl/kt_pkg.sv
${KT_ROOT}/rtl/kt_pol_pkg.sv
${KT_ROOT}/rtl/kt_fifo.sv
${KT_ROOT}/rtl/kt_axis_slice.sv
${KT_ROOT}/rtl/kt_rx_window.sv
${KT_ROOT}/rtl/kt_rx_ext_walk.sv
${KT_ROOT}/rtl/kt_rx_key.sv
${KT_ROOT}/rtl/kt_rx_crc.sv
${KT_ROOT}/rtl/kt_rx_parser.sv
${KT_ROOT}/rtl/kt_pol_join.sv
${KT_ROOT}/dv/parser/kt_parser_ref_pkg.sv
${KT_ROOT}/dv/parser/kt_parser_tb_pkg.sv
${KT_ROOT}/dv/pol_join/kt_pol_join_ref_pkg.sv
${KT_ROOT}/dv/pol_join/tb_pol_join.sv
