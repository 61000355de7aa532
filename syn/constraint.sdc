# Bushbaby timing constraints

# Port budget
# The partner of a port is assumed to change every input between 0.5 ns and 3.75 ns after the
# clock edge and to need every output 3.75 ns before the next edge. The minimum output delay of
# -0.5 ns holds every output until 0.5 ns after the edge, which is what the partner's own minimum
# input delay assumes. The home's cache-port and I/O-port inputs may arrive up to 8.75 ns after the
# edge, the cycle less the partner's output delay, because a reset asserted in an L1D or the I/O
# agent reaches them through the partner's asynchronous clears that late.
set io_delay_max 3.75
set io_delay_min 0.5
set output_hold_min -0.5
set link_delay_max 8.75

# Core clock
create_clock -name clk_i -period 12.5 [get_ports clk_i]

# Inputs, with the reset rst_ni
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $io_delay_max $data_inputs
set_input_delay -clock clk_i -min $io_delay_min $data_inputs

# Link inputs of the home
# Select by the linked top, because the L1D and the units laid out alone read this file too. Use
# current_design, which OpenSTA and every OpenROAD step answer, as DESIGN_NAME is unset in plain sta.
if {[current_design] eq "bb_home"} {
  set_input_delay -clock clk_i -max $link_delay_max [get_ports {l1d_home_* io_home_*}]
}

# Outputs
set_output_delay -clock clk_i -max $io_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_hold_min [all_outputs]

# No timing exceptions. The synchronized reset is timed by its recovery and removal checks at every
# stage, so the figures before placement, where its net of about 4,000 loads is still unbuffered,
# show it as the worst setup path. Its assertion through the asynchronous clears to the outputs is
# timed in the final report alone (syn/corner_slack.tcl), because OpenSTA leaves clear arcs out.
