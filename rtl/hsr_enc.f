hsr_pkg.sv
hsr_regs_pkg.sv
hsr_enc_core_pkg.sv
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
hsr_enc_splitter.sv
hsr_enc_splitter_chk.sv
hsr_enc_infifo.sv
hsr_enc_infifo_chk.sv
hsr_color_fwd.sv
hsr_linebuf.sv
hsr_linebuf_chk.sv
hsr_rate_ctrl.sv
hsr_rate_ctrl_chk.sv
hsr_enc_ich.sv
hsr_enc_ich_chk.sv
hsr_enc_lookahead.sv
hsr_enc_ich_match.sv
hsr_enc_ich_match_chk.sv
hsr_enc_decide.sv
hsr_enc_loop.sv
hsr_enc_sizes.sv
hsr_enc_core.sv
hsr_enc_core_chk.sv
hsr_enc_ssenc.sv
hsr_enc_ssenc_chk.sv
hsr_enc_balance.sv
hsr_enc_balance_chk.sv
hsr_enc_muxmodel.sv
hsr_enc_muxmodel_chk.sv
hsr_enc_ratebuf.sv
hsr_enc_ratebuf_chk.sv
hsr_crc_step.sv
hsr_crc_step_chk.sv
hsr_chunk_packer.sv
hsr_chunk_packer_chk.sv
hsr_enc.sv
hsr_enc_chk.sv
