hsr_pkg.sv
hsr_regs_pkg.sv
hsr_reset_sync.sv
hsr_fifo.sv
hsr_fifo_chk.sv
hsr_skid.sv
hsr_skid_chk.sv
hsr_ram_pkg.sv
hsr_ram_sp.sv
hsr_ram_sp_chk.sv
hsr_ram_1r1w.sv
hsr_ram_1r1w_chk.sv
hsr_apb_slave.sv
hsr_cfg_stage.sv
hsr_cfg_derive.sv
hsr_cfg_check.sv
hsr_cfg_bank.sv
hsr_regs.sv
hsr_regs_chk.sv
hsr_crc_step.sv
hsr_chunk_demux.sv
hsr_chunk_demux_chk.sv
hsr_dec_rxbuf.sv
hsr_dec_rxbuf_chk.sv
hsr_rate_ctrl.sv
hsr_rate_ctrl_chk.sv
hsr_dec_wordq.sv
hsr_dec_funnel.sv
hsr_dec_ssdec.sv
hsr_dec_parse.sv
hsr_dec_front.sv
hsr_dec_front_chk.sv
hsr_linebuf.sv
hsr_linebuf_chk.sv
hsr_ich.sv
hsr_ich_chk.sv
hsr_dec_loop.sv
hsr_color_inv.sv
hsr_dec_back.sv
hsr_dec_back_chk.sv
hsr_dec_outbuf.sv
hsr_dec_outbuf_chk.sv
hsr_raster_out.sv
hsr_raster_out_chk.sv
hsr_dec.sv
hsr_dec_chk.sv
