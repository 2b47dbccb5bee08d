[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
read_slang hsr_pkg.sv hsr_ram_sp_cut.sv hsr_fifo.sv hsr_enc_ratebuf.sv mutant.sv M11.sv --top hsr_enc_ratebuf_miter
prep -top hsr_enc_ratebuf_miter

[files]
{root}/rtl/hsr_pkg.sv
{root}/formal/hsr_ram_sp_cut.sv
{root}/rtl/hsr_fifo.sv
{root}/rtl/hsr_enc_ratebuf.sv
{mutant}
{root}/dv/mutants/equiv/M11.sv
