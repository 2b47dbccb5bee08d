# Times are in ps, the time unit of the ASAP7 libraries.

# CLOCK
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# A unit of an engine talks only to registers of its neighbours on clk. Each side keeps 30% of
# the period for its own logic and the wire. The minimum values are a neighbour's clock to output
# and hold margin.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 20
set output_min_delay 10

# The neighbours' registers hang on the same clock tree as the unit's own, so every port is timed
# from the clock at one of the unit's register clock pins: the ideal clock before the tree is built
# and the tree's insertion delay after it. Against the ideal clock a neighbour would launch a whole
# tree ahead of the unit, and the flow would pad every input path with hold buffers.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

set inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $io_max_delay -clock clk -reference_pin $reference_pin $inputs
set_input_delay -min $input_min_delay -clock clk -reference_pin $reference_pin $inputs
set_output_delay -max $io_max_delay -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_min_delay -clock clk -reference_pin $reference_pin [all_outputs]
