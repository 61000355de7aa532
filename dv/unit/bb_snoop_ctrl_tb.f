rtl/bb_fabric_pkg.sv
rtl/bb_l1d_pkg.sv
rtl/bb_sram_sp.sv
rtl/bb_snoop_ctrl.sv
rtl/bb_snoop_ctrl_checker.sv
dv/unit/bb_snoop_ctrl_tb.sv
