[options]
mode bmc
timeout 300
depth 7

[engines]
abc bmc3

[script]
read_slang bb_fabric_pkg.sv bb_home_pkg.sv bb_home_ack_wait.sv bb_home_table.sv bb_home_table_formal.sv --top bb_home_table_formal
prep -top bb_home_table_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_home_pkg.sv
../../rtl/bb_home_ack_wait.sv
../../rtl/bb_home_table.sv
bb_home_table_formal.sv
