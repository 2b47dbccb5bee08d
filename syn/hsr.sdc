# Times are in ps, the time unit of the ASAP7 libraries.

# CLOCK
set clk_period 2083

create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# Every port is taken to come from or go to a register of a neighbouring block on clk, which keeps
# 30% of the period for its own logic and the wire. The minimum input delay is that block's least
# clock to output. Its hold time h is a minimum output delay of -h, with h = 23 ps as in the
# layout's unit constraints.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 20
set output_min_delay -23

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

set_input_delay -max $io_max_delay -clock clk $data_inputs
set_input_delay -min $input_min_delay -clock clk $data_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]

# RESET
# rst_n goes only to the clear pins of the reset synchronizer, which asserts asynchronously and
# releases on clk, so the port is cut from timing. The synchronized reset that leaves it is
# still timed as recovery and removal at every register it clears.
set_input_delay -max $io_max_delay -clock clk [get_ports rst_n]
set_input_delay -min $input_min_delay -clock clk [get_ports rst_n]
set_false_path -from [get_ports rst_n]
