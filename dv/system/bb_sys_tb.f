--timescale 1ns/1ps
-f rtl/bb_home.f
rtl/bb_l1d_pkg.sv
rtl/bb_lsu_pkg.sv
rtl/bb_sram_sp.sv
rtl/bb_clock_gate.sv
rtl/bb_store_buffer.sv
rtl/bb_replay_queue.sv
rtl/bb_lr_reservation.sv
rtl/bb_lsu_s0.sv
rtl/bb_lsu_s1.sv
rtl/bb_lsu_s2.sv
rtl/bb_lsu.sv
rtl/bb_arrays.sv
rtl/bb_mshr_entry.sv
rtl/bb_mshr_install.sv
rtl/bb_mshr_file.sv
rtl/bb_victim_buffer.sv
rtl/bb_fabric_port.sv
rtl/bb_snoop_ctrl.sv
rtl/bb_apb_regs.sv
rtl/bb_event_counters.sv
rtl/bb_power_ctrl.sv
rtl/bb_l1d.sv
-f rtl/bb_l1d_checkers.f
-f rtl/bb_home_checkers.f
+incdir+dv/system
dv/system/bb_sys_tb_if.sv
dv/system/bb_sys_tb_pkg.sv
dv/system/bb_sys_tb.sv
