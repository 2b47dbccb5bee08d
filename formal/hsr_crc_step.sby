[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang hsr_pkg.sv hsr_crc_step.sv hsr_crc_bit_fv.sv hsr_crc_step_fv.sv --top hsr_crc_step_fv
prep -top hsr_crc_step_fv
flatten
opt -full

[files]
rtl/hsr_pkg.sv
rtl/hsr_crc_step.sv
formal/hsr_crc_bit_fv.sv
formal/hsr_crc_step_fv.sv
