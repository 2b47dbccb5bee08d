[gold]
read_slang {root}/rtl/hsr_pkg.sv {box:hsr_fifo} {box:hsr_crc_step} {root}/rtl/hsr_chunk_demux.sv --top hsr_chunk_demux
prep -top hsr_chunk_demux

[gate]
read_slang {root}/rtl/hsr_pkg.sv {box:hsr_fifo} {box:hsr_crc_step} {mutant} --top hsr_chunk_demux
prep -top hsr_chunk_demux

[strategy sat]
use sat
depth 5
