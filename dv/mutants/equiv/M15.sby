[tasks]
wordq
front

[options]
wordq: mode prove
wordq: depth 3
front: mode bmc
front: depth 3

[engines]
wordq: smtbmc boolector
front: smtbmc boolector

[script]
wordq: read_slang hsr_pkg.sv hsr_dec_wordq.sv mutant.sv M15_wordq.sv --top hsr_dec_wordq_miter
wordq: prep -top hsr_dec_wordq_miter
front: read_slang hsr_pkg.sv hsr_fifo.sv hsr_rate_ctrl.sv hsr_dec_wordq.sv hsr_dec_funnel.sv hsr_dec_ssdec.sv hsr_dec_front.sv M15_front.sv --top hsr_dec_front
front: prep -top hsr_dec_front

[files]
{root}/rtl/hsr_pkg.sv
{root}/rtl/hsr_fifo.sv
{root}/rtl/hsr_rate_ctrl.sv
{root}/rtl/hsr_dec_wordq.sv
{root}/rtl/hsr_dec_funnel.sv
{root}/rtl/hsr_dec_ssdec.sv
{root}/rtl/hsr_dec_front.sv
{mutant}
{root}/dv/mutants/equiv/M15_wordq.sv
{root}/dv/mutants/equiv/M15_front.sv
