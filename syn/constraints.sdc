# Dandiya-OFE timing constraints

# Create the clock
# ASAP7 timing is in picoseconds, so 2500 is 400 MHz.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Create the port clock
# The ports face flops of neighbouring units, whose clock comes through the chip's clock tree
# about as late as ours reaches our own flops. A virtual clock with that delay as source latency
# stands for it, so port paths are timed against the clock as both ends see it after clock tree
# synthesis. Source latency is used because the flow propagates every clock after clock tree
# synthesis and would drop an ideal network latency. The trees that the flow builds in one unit
# reach the flops 180 to 300 ps after the clock port (fast and slow corner), so 220 sits between
# them and leaves small hold repairs on both input and output paths. A sub-unit whose own tree is
# much shorter sets PORT_CLOCK_LATENCY in syn/config.mk.
set port_clock_latency 220
if {[info exists ::env(PORT_CLOCK_LATENCY)]} {
  set port_clock_latency $::env(PORT_CLOCK_LATENCY)
}
create_clock -name port_clk -period $clock_period
set_clock_latency -source $port_clock_latency [get_clocks port_clk]

# Set port delays
# The maximum delays give a fifth of the period to the neighbour's clock-to-output or setup time
# and the wire. The minimum input delay of 50 is the neighbour's fastest clock-to-output, and the
# minimum output delay of -50 holds the data 50 past the edge for the neighbour's hold time.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock port_clk $data_inputs
set_input_delay -min 50 -clock port_clk $data_inputs
set_output_delay -max 500 -clock port_clk [all_outputs]
set_output_delay -min -50 -clock port_clk [all_outputs]
