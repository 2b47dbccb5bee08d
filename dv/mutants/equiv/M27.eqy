[gold]
read_slang {root}/rtl/hsr_pkg.sv {box:hsr_linebuf} {box:hsr_ich} {box:hsr_dec_loop} {box:hsr_color_inv} {root}/rtl/hsr_dec_back.sv --top hsr_dec_back
prep -top hsr_dec_back

[gate]
read_slang {root}/rtl/hsr_pkg.sv {box:hsr_linebuf} {box:hsr_ich} {box:hsr_dec_loop} {box:hsr_color_inv} {mutant} --top hsr_dec_back
prep -top hsr_dec_back

[strategy sat]
use sat
depth 5
