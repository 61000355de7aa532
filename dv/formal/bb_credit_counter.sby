[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang bb_credit_counter.sv bb_credit_counter_formal.sv --top bb_credit_counter_formal
prep -top bb_credit_counter_formal

[files]
../../rtl/bb_credit_counter.sv
bb_credit_counter_formal.sv
