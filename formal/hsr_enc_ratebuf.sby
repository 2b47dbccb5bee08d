[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang hsr_pkg.sv hsr_ram_sp_cut.sv hsr_fifo.sv hsr_enc_ratebuf.sv hsr_enc_ratebuf_fv.sv --top hsr_enc_ratebuf_fv
prep -top hsr_enc_ratebuf_fv

[files]
rtl/hsr_pkg.sv
formal/hsr_ram_sp_cut.sv
rtl/hsr_fifo.sv
rtl/hsr_enc_ratebuf.sv
formal/hsr_enc_ratebuf_fv.sv
