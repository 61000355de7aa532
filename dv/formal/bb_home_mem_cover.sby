[options]
mode cover
timeout 300
depth 20

[engines]
smtbmc boolector

[script]
read_slang bb_fabric_pkg.sv bb_home_pkg.sv bb_home_mem.sv bb_home_mem_formal.sv --top bb_home_mem_formal
prep -top bb_home_mem_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_home_pkg.sv
../../rtl/bb_home_mem.sv
bb_home_mem_formal.sv
