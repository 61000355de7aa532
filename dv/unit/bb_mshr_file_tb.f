rtl/bb_fabric_pkg.sv
rtl/bb_l1d_pkg.sv
rtl/bb_sram_dp.sv
rtl/bb_mshr_entry.sv
rtl/bb_mshr_install.sv
rtl/bb_mshr_file.sv
rtl/bb_mshr_file_checker.sv
dv/unit/bb_mshr_file_tb.sv
