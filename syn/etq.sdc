# Etamine-QCS timing constraints
# ASAP7 libraries time in picoseconds.

set clock_period 2083

# Converter word clock, 480 MHz
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Port delays
# The converters and the AXI fabric launch and capture every port in a register
# on i_clk. The maximum of 30% of the period leaves them clock-to-output and
# top-level wire. For the hold checks the outside is a bare flip-flop: an input
# arrives no earlier than 5% of the period, and an output must stay stable for
# the capture flip-flop's hold time, which is at most 19.4 ps for DFFHQNx1 in
# the slow library and 6.0 ps in the fast one.
set input_max [expr {round(0.30 * $clock_period)}]
set input_min [expr {round(0.05 * $clock_period)}]
set output_max [expr {round(0.30 * $clock_period)}]
set output_min -20

# Every input but the clock, the synchronous reset among them
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max $input_max $data_inputs
set_input_delay -clock i_clk -min $input_min $data_inputs

set_output_delay -clock i_clk -max $output_max [all_outputs]
set_output_delay -clock i_clk -min $output_min [all_outputs]
