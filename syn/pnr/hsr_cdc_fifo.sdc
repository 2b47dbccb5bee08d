# Times are in ps, the time unit of the ASAP7 libraries.

# CLOCKS
# The write and read clocks have no phase relation. Each is timed at 480 MHz, the faster end of
# both the core clock and the link clock. The groups take -allow_paths because without it the
# router's timer drops every path between them, the bounds below included.
set clk_period 2083
create_clock -name wr_clk -period $clk_period [get_ports wr_clk]
create_clock -name rd_clk -period $clk_period [get_ports rd_clk]
set_clock_groups -asynchronous -allow_paths -group [get_clocks wr_clk] -group [get_clocks rd_clk]

# CROSSINGS
# A Gray pointer or an agreement level must reach its first synchronizer flop within one period,
# or two of its bits could be sampled on different edges and the code would no longer change one
# bit at a time. The agreement levels need it because a half reads the other's pointer two edges
# after the last level falls. The bound leaves out the clock latencies, which mean nothing between
# these clocks. Hold is not checked across, since the edges have no fixed order.
set_max_delay $clk_period -ignore_clock_latency -from [get_cells {wr_gray_q*}] \
  -to [get_cells {u_rd_pointer_sync.capture_q*}]
set_max_delay $clk_period -ignore_clock_latency -from [get_cells {rd_gray_q*}] \
  -to [get_cells {u_wr_pointer_sync.capture_q*}]
set_max_delay $clk_period -ignore_clock_latency \
  -from [get_cells {u_wr_half_reset.pending_q* u_wr_half_reset.request_q* u_wr_half_reset.answer_q*}] \
  -to [get_cells {u_rd_half_reset.u_*_sync.capture_q*}]
set_max_delay $clk_period -ignore_clock_latency \
  -from [get_cells {u_rd_half_reset.pending_q* u_rd_half_reset.request_q* u_rd_half_reset.answer_q*}] \
  -to [get_cells {u_wr_half_reset.u_*_sync.capture_q*}]
set_false_path -hold -from [get_clocks wr_clk] -to [get_clocks rd_clk]
set_false_path -hold -from [get_clocks rd_clk] -to [get_clocks wr_clk]

# An entry is read on the read clock at least two read periods after its write pointer left, so
# one period bounds the storage to read register path with a period to spare.
set_max_delay $clk_period -ignore_clock_latency -from [get_cells {mem_q*}] \
  -to [get_cells {out_data_q*}]

# RESETS
# Each reset input is asserted asynchronously and released through the reset synchronizer of its
# own half, whose first flop may go metastable on release by design.
set_false_path -from [get_ports {wr_rst_n rd_rst_n}]

# PORT BUDGETS
# As in the engine units, each side keeps 30% of its period for its own logic and the wire, a
# neighbour's hold time of 23 ps is a minimum output delay of -23 ps, and every port is timed from a
# register clock pin of its own clock.
set io_max_delay [expr {0.3 * $clk_period}]
set input_min_delay 20
set output_min_delay -23

foreach {clock inputs outputs} {
  wr_clk {wr_valid wr_data*} {wr_ready wr_peer_in_reset}
  rd_clk {rd_ready} {rd_valid rd_data* rd_peer_in_reset}
} {
  set reference_pin [lindex [all_registers -clock $clock -edge_triggered -clock_pins] 0]
  set_input_delay -max $io_max_delay -clock $clock -reference_pin $reference_pin [get_ports $inputs]
  set_input_delay -min $input_min_delay -clock $clock -reference_pin $reference_pin [get_ports $inputs]
  set_output_delay -max $io_max_delay -clock $clock -reference_pin $reference_pin [get_ports $outputs]
  set_output_delay -min $output_min_delay -clock $clock -reference_pin $reference_pin \
    [get_ports $outputs]
}
