[gold]
read_slang {root}/rtl/hsr_pkg.sv {box:hsr_fifo} {box:hsr_crc_step} {root}/rtl/hsr_chunk_packer.sv --top hsr_chunk_packer
prep -top hsr_chunk_packer

[gate]
read_slang {root}/rtl/hsr_pkg.sv {box:hsr_fifo} {box:hsr_crc_step} {mutant} --top hsr_chunk_packer
prep -top hsr_chunk_packer

[strategy sat]
use sat
depth 5
