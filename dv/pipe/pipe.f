+incdir+../../rtl
../../rtl/kt_pkg.sv
../../rtl/kt_ram_sp.sv
../../rtl/kt_flow_scanner.sv
../../rtl/kt_flow_table.sv
../../rtl/kt_update_pipe.sv
kt_pipe_tb_alu.sv
kt_pipe_tb.sv
