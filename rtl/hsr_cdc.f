hsr_reset_sync.sv
hsr_cdc_sync.sv
hsr_cdc_sync_chk.sv
hsr_cdc_reset_chk.sv
hsr_cdc_half_reset.sv
hsr_cdc_fifo.sv
hsr_cdc_fifo_chk.sv
hsr_cdc_handshake.sv
hsr_cdc_handshake_chk.sv
