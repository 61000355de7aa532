rtl/bb_home_cache_port_checker.sv
rtl/bb_home_io_port_checker.sv
rtl/bb_home_table_checker.sv
rtl/bb_home_dir_checker.sv
rtl/bb_home_engine_checker.sv
rtl/bb_home_evict_checker.sv
rtl/bb_home_mem_checker.sv
rtl/bb_home_regs_checker.sv
