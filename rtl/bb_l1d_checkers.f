rtl/bb_arrays_checker.sv
rtl/bb_lsu_checker.sv
rtl/bb_store_buffer_checker.sv
rtl/bb_mshr_file_checker.sv
rtl/bb_victim_buffer_checker.sv
rtl/bb_fabric_port_checker.sv
rtl/bb_snoop_ctrl_checker.sv
rtl/bb_power_ctrl_checker.sv
rtl/bb_clock_gating_checker.sv
