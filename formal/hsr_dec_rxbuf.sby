[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc boolector

[script]
read_slang hsr_pkg.sv hsr_ram_sp_cut.sv hsr_fifo.sv hsr_dec_rxbuf.sv hsr_dec_rxbuf_fv.sv --top hsr_dec_rxbuf_fv
prep -top hsr_dec_rxbuf_fv

[files]
rtl/hsr_pkg.sv
formal/hsr_ram_sp_cut.sv
rtl/hsr_fifo.sv
rtl/hsr_dec_rxbuf.sv
formal/hsr_dec_rxbuf_fv.sv
