# Bushbaby-L1D timing constraints

set io_delay_max 3.75

# Neighbouring blocks are assumed to put at least 0.5 ns of flop and wire delay on either side of a port.
set io_delay_min 0.5

# Core clock
create_clock -name clk_i -period 12.5 [get_ports clk_i]

# Inputs, with the reset rst_ni
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $io_delay_max $data_inputs
set_input_delay -clock clk_i -min $io_delay_min $data_inputs

# Outputs
set_output_delay -clock clk_i -max $io_delay_max [all_outputs]
set_output_delay -clock clk_i -min $io_delay_min [all_outputs]

# No timing exceptions. The synchronized reset is timed by its recovery and removal checks at every
# stage, so the figures before placement, where its net of about 4,000 loads is still unbuffered,
# show it as the worst setup path.
