rtl/bb_fabric_pkg.sv
rtl/bb_l1d_pkg.sv
rtl/bb_credit_counter.sv
rtl/bb_fabric_port.sv
rtl/bb_fabric_port_checker.sv
dv/unit/bb_fabric_port_tb.sv
