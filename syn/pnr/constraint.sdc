# Times are in ps, the time unit of the ASAP7 libraries.

# CLOCK
set clk_period 2083
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGETS
# A port whose neighbour talks through a register keeps 30% of the period for that register and
# the wire, and the unit has the rest.
set io_max_delay [expr {0.3 * $clk_period}]

# The minimum input delay is a neighbour's least clock to output. A neighbour's hold time h is a
# minimum output delay of -h. We take h = 23 ps, the largest hold time of the library's flops
# (DFFHQNx1, DFFHQNx2, DFFASRHQNx1) at the fast corner for clock and data transitions up to
# 80 ps. At the slow corner they reach 42 ps, which the flow's hold repair reaches with its
# 20 ps margin.
set input_min_delay 20
set output_min_delay -23

# CROSSINGS
# Where logic lies on the driving side of a boundary, a path runs from a register of one unit
# through logic in both into a register of the other. Each row is a driving unit and port, the
# receiving unit and port, and the time after the clock edge at which the signal crosses. The
# driver's output delay is the period less that time and the receiver's input delay is the time,
# so the two shares add up to one period. The times split the slack that each path had in the
# synthesis of its units. A row through logic in the middle unit (the balance FIFO's word_ready to
# the model's bal_pop, the packer's beat_req to the rate buffer's beat_gnt, the demux's
# rx_chunk_first to the receive buffer's wr_ready, the receive buffer's beat_avail to the front's
# beat_req and beat_fetch) leaves that unit the time between its two rows.
set crossings {
  hsr_enc_infifo   in_valid          hsr_enc_core      in_valid           700
  hsr_enc_core     in_ready          hsr_enc_infifo    in_ready           860
  hsr_enc_core     grp               hsr_enc_ssenc     grp               1000
  hsr_enc_muxmodel core_stall_next   hsr_enc_core      stall_next        1450
  hsr_enc_balance  word_ready        hsr_enc_muxmodel  bal_ready          550
  hsr_enc_balance  word_data         hsr_enc_muxmodel  bal_data          1200
  hsr_enc_muxmodel bal_pop           hsr_enc_balance   word_pop          1250
  hsr_enc_muxmodel bal_line_done     hsr_enc_balance   line_done         1250
  hsr_enc_muxmodel chunk_release     hsr_enc_ratebuf   chunk_release      900
  hsr_enc_ratebuf  chunk_valid       hsr_chunk_packer  chunk_valid        600
  hsr_enc_ratebuf  chunk_bits        hsr_chunk_packer  chunk_bits         600
  hsr_enc_ratebuf  chunk_first       hsr_chunk_packer  chunk_first        600
  hsr_enc_ratebuf  chunk_bank        hsr_chunk_packer  chunk_bank         600
  hsr_enc_ratebuf  beat_data         hsr_chunk_packer  beat_data          650
  hsr_chunk_packer beat_req          hsr_enc_ratebuf   beat_req           650
  hsr_enc_ratebuf  beat_gnt          hsr_chunk_packer  beat_gnt          1100
  hsr_chunk_demux  rx_valid          hsr_dec_rxbuf     wr_valid           980
  hsr_chunk_demux  rx_chunk_first    hsr_dec_rxbuf     wr_chunk_first     800
  hsr_dec_rxbuf    wr_ready          hsr_chunk_demux   rx_ready          1250
  hsr_chunk_demux  rx_data           hsr_dec_rxbuf     wr_data           1000
  hsr_chunk_demux  rx_line_bits      hsr_dec_rxbuf     wr_line_bits       890
  hsr_chunk_demux  rx_parity         hsr_dec_rxbuf     wr_parity          770
  hsr_chunk_demux  rx_row_first      hsr_dec_rxbuf     wr_row_first      1000
  hsr_chunk_demux  rx_frame_first    hsr_dec_rxbuf     wr_frame_first    1000
  hsr_dec_rxbuf    chunk_drop        hsr_dec_front     chunk_drop         900
  hsr_dec_rxbuf    chunk_valid       hsr_dec_front     chunk_valid        900
  hsr_dec_rxbuf    chunk_end_bits    hsr_dec_front     chunk_end_bits    1200
  hsr_dec_rxbuf    beat_avail        hsr_dec_front     beat_avail        1040
  hsr_dec_rxbuf    next_beat_avail   hsr_dec_front     next_beat_avail    900
  hsr_dec_rxbuf    beat_data         hsr_dec_front     beat_data         1100
  hsr_dec_front    beat_req          hsr_dec_rxbuf     beat_req          1420
  hsr_dec_front    beat_fetch        hsr_dec_rxbuf     beat_fetch        1290
  hsr_dec_front    chunk_done        hsr_dec_rxbuf     chunk_done        1160
  hsr_dec_front    grp               hsr_dec_back      grp                950
  hsr_dec_front    grp_valid         hsr_dec_back      grp_valid          800
  hsr_dec_back     grp_ready         hsr_dec_front     grp_ready         1200
}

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

# The unit's own rows replace the register budget of their ports.
foreach {driver driver_port receiver receiver_port crossing_time} $crossings {
  if {$driver eq $::env(DESIGN_NAME)} {
    set_output_delay -max [expr {$clk_period - $crossing_time}] -clock clk \
      -reference_pin $reference_pin [get_ports -quiet [list $driver_port "$driver_port\[*\]"]]
  }
  if {$receiver eq $::env(DESIGN_NAME)} {
    set_input_delay -max $crossing_time -clock clk -reference_pin $reference_pin \
      [get_ports -quiet [list $receiver_port "$receiver_port\[*\]"]]
  }
}
