--timescale 1ns/1ps
+incdir+dv/tb
dv/tb/bb_l1d_tb_if.sv
dv/tb/bb_l1d_tb_pkg.sv
dv/tb/bb_l1d_tb_tests.sv
dv/tb/bb_l1d_tb_probes.sv
dv/tb/bb_l1d_tb.sv
dv/tb/bb_l1d_tb_cover.sv
dv/tb/bb_l1d_tb_port_trace.sv
