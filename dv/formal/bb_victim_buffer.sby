[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang bb_fabric_pkg.sv bb_l1d_pkg.sv bb_victim_buffer.sv bb_victim_buffer_formal.sv --top bb_victim_buffer_formal
prep -top bb_victim_buffer_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_l1d_pkg.sv
../../rtl/bb_victim_buffer.sv
bb_victim_buffer_formal.sv
