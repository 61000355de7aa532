[options]
mode cover
timeout 300
depth 40

[engines]
smtbmc yices

[script]
read_slang bb_credit_counter.sv bb_credit_counter_formal.sv --top bb_credit_counter_formal
prep -top bb_credit_counter_formal

[files]
../../rtl/bb_credit_counter.sv
bb_credit_counter_formal.sv
