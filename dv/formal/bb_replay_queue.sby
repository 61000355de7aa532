[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang bb_fabric_pkg.sv bb_l1d_pkg.sv bb_replay_queue.sv bb_replay_queue_formal.sv --top bb_replay_queue_formal
prep -top bb_replay_queue_formal

[files]
../../rtl/bb_fabric_pkg.sv
../../rtl/bb_l1d_pkg.sv
../../rtl/bb_replay_queue.sv
bb_replay_queue_formal.sv
