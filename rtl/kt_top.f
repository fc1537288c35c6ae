+incdir+${KT_ROOT}/rtl
${KT_ROOT}/rtl/kt_pkg.sv
${KT_ROOT}/rtl/kt_rst_sync.sv
${KT_ROOT}/rtl/kt_fifo.sv
${KT_ROOT}/rtl/kt_axis_slice.sv
${KT_ROOT}/rtl/kt_ram_sp.sv
${KT_ROOT}/rtl/kt_rx_crc.sv
${KT_ROOT}/rtl/kt_rx_window.sv
${KT_ROOT}/rtl/kt_rx_ext_walk.sv
${KT_ROOT}/rtl/kt_rx_key.sv
${KT_ROOT}/rtl/kt_rx_parser.sv
${KT_ROOT}/rtl/kt_meta_fifo.sv
${KT_ROOT}/rtl/kt_entropy_table.sv
${KT_ROOT}/rtl/kt_entropy.sv
${KT_ROOT}/rtl/kt_flow_table.sv
${KT_ROOT}/rtl/kt_flow_scanner.sv
${KT_ROOT}/rtl/kt_update_pipe.sv
${KT_ROOT}/rtl/kt_recip.sv
${KT_ROOT}/rtl/kt_mul.sv
${KT_ROOT}/rtl/kt_feature_alu.sv
${KT_ROOT}/rtl/kt_tree_stage.sv
${KT_ROOT}/rtl/kt_tree.sv
${KT_ROOT}/rtl/kt_verdict.sv
${KT_ROOT}/rtl/kt_export.sv
${KT_ROOT}/rtl/kt_apb_completer.sv
${KT_ROOT}/rtl/kt_regs.sv
${KT_ROOT}/rtl/kt_top.sv
