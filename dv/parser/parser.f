+incdir+../../rtl
../../rtl/kt_pkg.sv
../../rtl/kt_fifo.sv
../../rtl/kt_axis_slice.sv
../../rtl/kt_rx_window.sv
../../rtl/kt_rx_ext_walk.sv
../../rtl/kt_rx_key.sv
../../rtl/kt_rx_crc.sv
../../rtl/kt_rx_parser.sv
../../rtl/kt_meta_fifo.sv
kt_parser_ref_pkg.sv
kt_parser_tb_pkg.sv
tb_parser.sv
