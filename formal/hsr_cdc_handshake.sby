[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 100
multiclock on

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang hsr_reset_sync.sv hsr_cdc_sync.sv hsr_cdc_half_reset.sv hsr_cdc_handshake.sv hsr_cdc_handshake_fv.sv --top hsr_cdc_handshake_fv
prep -top hsr_cdc_handshake_fv

[files]
rtl/hsr_reset_sync.sv
rtl/hsr_cdc_sync.sv
rtl/hsr_cdc_half_reset.sv
rtl/hsr_cdc_handshake.sv
formal/hsr_cdc_handshake_fv.sv
