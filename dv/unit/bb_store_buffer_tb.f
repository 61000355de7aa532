rtl/bb_fabric_pkg.sv
rtl/bb_l1d_pkg.sv
rtl/bb_store_buffer.sv
rtl/bb_store_buffer_checker.sv
dv/unit/bb_store_buffer_tb.sv
