[options]
mode cover
timeout 300
depth 16

[engines]
smtbmc yices

[script]
read_slang bb_fabric_pkg.sv bb_l1d_pkg.sv bb_store_buffer.sv bb_store_buffer_formal.sv --top bb_store_buffer_formal
prep -top bb_store_buffer_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_l1d_pkg.sv
../../rtl/bb_store_buffer.sv
bb_store_buffer_formal.sv
