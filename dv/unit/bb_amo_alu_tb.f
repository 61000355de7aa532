rtl/bb_fabric_pkg.sv
rtl/bb_l1d_pkg.sv
rtl/bb_amo_alu.sv
dv/unit/bb_amo_alu_tb.sv
