--timescale 1ns/1ps
+incdir+dv/home
dv/home/bb_home_tb_if.sv
dv/home/bb_home_tb_pkg.sv
dv/home/bb_home_tb.sv
