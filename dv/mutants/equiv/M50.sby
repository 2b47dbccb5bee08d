# Unbounded k-induction under the demultiplexer's chunk-size bound, from a common start state.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_sp_cut.sv hsr_dec_rxbuf.sv mutant.sv M50.sv --top hsr_dec_rxbuf_miter
prep -top hsr_dec_rxbuf_miter
flatten
memory_map
opt -fast

[files]
{root}/rtl/hsr_pkg.sv
{root}/rtl/hsr_ram_pkg.sv
{root}/formal/hsr_ram_sp_cut.sv
{root}/rtl/hsr_dec_rxbuf.sv
{mutant}
{root}/dv/mutants/equiv/M50.sv
