# Dandiya-OFE timing constraints

# Create the clock
# ASAP7 timing is in picoseconds, so 2500 is 400 MHz.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Create the port clock
# The ports face flops of neighbouring units, whose clock arrives through the chip's clock tree
# with about the insertion delay that our own tree gives our flops. A virtual clock with that
# latency stands for it, so port paths are timed against the clock as both ends see it after
# clock tree synthesis. 500 is the middle of what the flow builds inside one unit (about 400 to
# 900 in the larger units).
set port_clock_latency 500
create_clock -name port_clk -period $clock_period
set_clock_latency $port_clock_latency [get_clocks port_clk]

# Set port delays
# The maximum delays give a fifth of the period to the neighbour's clock-to-output or setup time
# and the wire. The minimum input delay of 50 is the neighbour's fastest clock-to-output, and the
# minimum output delay of -50 holds the data 50 past the edge for the neighbour's hold time.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock port_clk $data_inputs
set_input_delay -min 50 -clock port_clk $data_inputs
set_output_delay -max 500 -clock port_clk [all_outputs]
set_output_delay -min -50 -clock port_clk [all_outputs]
