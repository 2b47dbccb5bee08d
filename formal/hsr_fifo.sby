[options]
mode bmc
depth 20

[engines]
smtbmc boolector

[script]
read_slang hsr_fifo.sv hsr_fifo_fv.sv --top hsr_fifo_fv
prep -top hsr_fifo_fv

[files]
rtl/hsr_fifo.sv
formal/hsr_fifo_fv.sv
