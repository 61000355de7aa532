[options]
mode cover
timeout 300
depth 30

[engines]
smtbmc yices

[script]
read_slang bb_fabric_pkg.sv bb_l1d_pkg.sv bb_credit_counter.sv bb_fabric_port.sv bb_fabric_port_formal.sv --top bb_fabric_port_formal -G LINK_DROPS=1
prep -top bb_fabric_port_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_l1d_pkg.sv
../../rtl/bb_credit_counter.sv
../../rtl/bb_fabric_port.sv
bb_fabric_port_formal.sv
