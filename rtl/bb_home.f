rtl/bb_fabric_pkg.sv
rtl/bb_home_pkg.sv
rtl/bb_sram_dp.sv
rtl/bb_reset_sync.sv
rtl/bb_credit_counter.sv
rtl/bb_amo_alu.sv
rtl/bb_home_cache_port.sv
rtl/bb_home_io_port.sv
rtl/bb_home_ack_wait.sv
rtl/bb_home_table.sv
rtl/bb_home_dir.sv
rtl/bb_home_slot.sv
rtl/bb_home_snoop_seq.sv
rtl/bb_home_engine.sv
rtl/bb_home_evict.sv
rtl/bb_home_mem.sv
rtl/bb_home_regs.sv
rtl/bb_home.sv
