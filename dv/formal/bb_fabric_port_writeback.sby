[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang bb_fabric_pkg.sv bb_l1d_pkg.sv bb_credit_counter.sv bb_fabric_port.sv bb_fabric_port_formal.sv --top bb_fabric_port_formal -G LINK_DROPS=0
prep -top bb_fabric_port_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_l1d_pkg.sv
../../rtl/bb_credit_counter.sv
../../rtl/bb_fabric_port.sv
bb_fabric_port_formal.sv
