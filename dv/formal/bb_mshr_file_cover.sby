[options]
mode cover
timeout 900
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS bb_fabric_pkg.sv bb_l1d_pkg.sv bb_sram_dp.sv bb_mshr_entry.sv bb_mshr_install.sv bb_mshr_file.sv bb_mshr_file_formal.sv --top bb_mshr_file_formal
prep -top bb_mshr_file_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_l1d_pkg.sv
../../rtl/bb_sram_dp.sv
../../rtl/bb_mshr_entry.sv
../../rtl/bb_mshr_install.sv
../../rtl/bb_mshr_file.sv
bb_mshr_file_formal.sv
