--timescale 1ns/1ps
+define+BB_L1D_TB_NO_PROBES
+incdir+dv/tb
rtl/bb_fabric_pkg.sv
rtl/bb_l1d_pkg.sv
dv/tb/bb_l1d_tb_if.sv
dv/tb/bb_l1d_tb_pkg.sv
dv/tb/bb_l1d_tb_tests.sv
dv/tb/bb_l1d_tb_probes.sv
dv/tb/bb_l1d_tb.sv
dv/gates/bb_l1d_gates.sv
dv/gates/sram_models.v
dv/gates/sg13g2_lgcp_1.v
