# The bound holds under the demultiplexer's protocol: every chunk is one slice line of B(L) bits
# in ceil(B(L) / 256) beats, with 1 <= B(L) <= 23040, the line budget of the rate model.
# The buffer's depth (256 beats) and descriptor count (4) are local parameters of the unit, so
# the proofs run at full size. The bound and head tasks are unbounded k-induction proofs. The
# full task is a bounded run that must fail: its trace fills the buffer in 258 cycles under the
# same assumptions, which shows that the bound proof does not hold vacuously.
[tasks]
head
bound
full

[options]
head: mode prove
head: depth 2
bound: mode prove
bound: depth 2
full: mode bmc
full: depth 264
full: expect fail

[engines]
head: smtbmc yices
bound: smtbmc bitwuzla
full: abc bmc3

[script]
head: read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_sp_cut.sv hsr_dec_rxbuf.sv hsr_dec_rxbuf_fv.sv --top hsr_dec_rxbuf_fv -G HEAD=1
bound: read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_sp_cut.sv hsr_dec_rxbuf.sv hsr_dec_rxbuf_fv.sv --top hsr_dec_rxbuf_fv
full: read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_sp_cut.sv hsr_dec_rxbuf.sv hsr_dec_rxbuf_fv.sv --top hsr_dec_rxbuf_fv -G FULL=1
prep -top hsr_dec_rxbuf_fv
flatten
memory_map
opt -fast

[files]
rtl/hsr_pkg.sv
rtl/hsr_ram_pkg.sv
formal/hsr_ram_sp_cut.sv
rtl/hsr_dec_rxbuf.sv
formal/hsr_dec_rxbuf_fv.sv
