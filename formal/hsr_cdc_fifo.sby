[tasks]
prove
order
cover

[options]
prove: mode prove
order: mode bmc
order: depth 58
cover: mode cover
cover: depth 100
multiclock on

[engines]
prove: abc pdr
order: abc bmc3
cover: smtbmc boolector

[script]
prove: read_slang -D FV_ORDER_BOUNDED hsr_reset_sync.sv hsr_cdc_sync.sv hsr_cdc_half_reset.sv hsr_cdc_fifo.sv hsr_cdc_fifo_fv.sv --top hsr_cdc_fifo_fv
~prove: read_slang hsr_reset_sync.sv hsr_cdc_sync.sv hsr_cdc_half_reset.sv hsr_cdc_fifo.sv hsr_cdc_fifo_fv.sv --top hsr_cdc_fifo_fv
prep -top hsr_cdc_fifo_fv

[files]
rtl/hsr_reset_sync.sv
rtl/hsr_cdc_sync.sv
rtl/hsr_cdc_half_reset.sv
rtl/hsr_cdc_fifo.sv
formal/hsr_cdc_fifo_fv.sv
