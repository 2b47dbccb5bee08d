# Unbounded k-induction on the small build's two slices. The CRC step is cut to zero in both
# copies: the flag reaches the outputs only through the check enable and its own update, and
# the field bits that the check compares still come from the free link data.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hsr_pkg.sv hsr_fifo.sv hsr_crc_step_cut.sv hsr_chunk_demux.sv mutant.sv M48.sv --top hsr_chunk_demux_miter -G NUM_SLICES=2
prep -top hsr_chunk_demux_miter
flatten
memory_map
opt -fast

[files]
{root}/rtl/hsr_pkg.sv
{root}/rtl/hsr_fifo.sv
{root}/formal/hsr_crc_step_cut.sv
{root}/rtl/hsr_chunk_demux.sv
{mutant}
{root}/dv/mutants/equiv/M48.sv
