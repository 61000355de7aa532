[options]
mode cover
timeout 300
depth 30

[engines]
smtbmc yices

[script]
read_slang bb_fabric_pkg.sv bb_home_pkg.sv bb_credit_counter.sv bb_home_cache_port.sv bb_home_cache_port_formal.sv --top bb_home_cache_port_formal
prep -top bb_home_cache_port_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_home_pkg.sv
../../rtl/bb_credit_counter.sv
../../rtl/bb_home_cache_port.sv
bb_home_cache_port_formal.sv
