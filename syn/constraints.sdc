# Dandiya-OFE timing constraints

# Create the clock
# ASAP7 timing is in picoseconds, so 2500 is 400 MHz.
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Set port delays
# Every port faces a flop of a neighbouring unit or of the system on the same clock. The
# maximum delays give a fifth of the period to that flop's clock-to-output time or setup time
# and the wire to it. The minimum input delay of 50 assumes the neighbour's clock arrives
# without insertion delay and the fastest clock-to-output, so hold is met against our whole
# clock tree. The minimum output delay of -50 asks the data to stay 50 past the edge for the
# receiving flop's hold time.
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min -50 -clock clk [all_outputs]
