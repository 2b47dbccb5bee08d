# Times are in ps, the time unit of the ASAP7 libraries.

# CLOCKS
# The source and destination clocks have no phase relation. Each is timed at 480 MHz, the faster
# end of both the core clock and the link clock. The groups take -allow_paths because without it
# the router's timer drops every path between them, the bounds below included.
set clk_period 2083
create_clock -name src_clk -period $clk_period [get_ports src_clk]
create_clock -name dst_clk -period $clk_period [get_ports dst_clk]
set_clock_groups -asynchronous -allow_paths -group [get_clocks src_clk] -group [get_clocks dst_clk]

# CROSSINGS
# The request, the acknowledge and each agreement level must reach its first synchronizer flop
# within one period. A half reads the other's toggle two edges after the last agreement level
# falls, so neither may arrive more than an edge after the other. The bound leaves out the clock
# latencies, which mean nothing between these clocks. Hold is not checked across, since the edges
# have no fixed order.
set_max_delay $clk_period -ignore_clock_latency -from [get_cells {src_req_q*}] \
  -to [get_cells {u_dst_req_sync.capture_q*}]
set_max_delay $clk_period -ignore_clock_latency -from [get_cells {dst_ack_q*}] \
  -to [get_cells {u_src_ack_sync.capture_q*}]
set_max_delay $clk_period -ignore_clock_latency \
  -from [get_cells {u_src_half_reset.pending_q* u_src_half_reset.request_q* u_src_half_reset.answer_q*}] \
  -to [get_cells {u_dst_half_reset.u_*_sync.capture_q*}]
set_max_delay $clk_period -ignore_clock_latency \
  -from [get_cells {u_dst_half_reset.pending_q* u_dst_half_reset.request_q* u_dst_half_reset.answer_q*}] \
  -to [get_cells {u_src_half_reset.u_*_sync.capture_q*}]
set_false_path -hold -from [get_clocks src_clk] -to [get_clocks dst_clk]
set_false_path -hold -from [get_clocks dst_clk] -to [get_clocks src_clk]

# The value is copied at least two destination periods after its request toggled, so one period
# bounds the source register to destination register path with a period to spare.
set_max_delay $clk_period -ignore_clock_latency -from [get_cells {src_data_q*}] \
  -to [get_cells {dst_data_q*}]

# RESETS
# Each reset input is asserted asynchronously and released through the reset synchronizer of its
# own half, whose first flop may go metastable on release by design.
set_false_path -from [get_ports {src_rst_n dst_rst_n}]

# PORT BUDGETS
# As in the engine units, each side keeps 30% of its period for its own logic and the wire, a
# neighbour's hold time of 23 ps is a minimum output delay of -23 ps, and every port is timed from a
# register clock pin of its own clock. The destination has no inputs.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 20
set output_min_delay -23

foreach {clock inputs outputs} {
  src_clk {src_valid src_data*} {src_ready src_busy src_done src_peer_in_reset}
  dst_clk {} {dst_valid dst_data* dst_peer_in_reset}
} {
  set reference_pin [lindex [all_registers -clock $clock -edge_triggered -clock_pins] 0]
  if {[llength $inputs] > 0} {
    set_input_delay -max $io_max_delay -clock $clock -reference_pin $reference_pin \
      [get_ports $inputs]
    set_input_delay -min $input_min_delay -clock $clock -reference_pin $reference_pin \
      [get_ports $inputs]
  }
  set_output_delay -max $io_max_delay -clock $clock -reference_pin $reference_pin [get_ports $outputs]
  set_output_delay -min $output_min_delay -clock $clock -reference_pin $reference_pin \
    [get_ports $outputs]
}
