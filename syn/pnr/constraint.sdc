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

set inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -max $io_max_delay -clock clk $inputs
set_input_delay -min $input_min_delay -clock clk $inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]
