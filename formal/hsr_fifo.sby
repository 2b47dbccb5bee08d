[tasks]
depth3
depth4

[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
depth3: read_slang hsr_fifo.sv hsr_fifo_fv.sv --top hsr_fifo_fv -G DEPTH=3
depth4: read_slang hsr_fifo.sv hsr_fifo_fv.sv --top hsr_fifo_fv -G DEPTH=4
prep -top hsr_fifo_fv

[files]
rtl/hsr_fifo.sv
formal/hsr_fifo_fv.sv
