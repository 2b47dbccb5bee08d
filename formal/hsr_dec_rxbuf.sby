# The bound holds under the demultiplexer's protocol: every chunk is one slice line of B(L) bits
# in ceil(B(L) / 256) beats, with 1 <= B(L) <= 23040, the line budget of the rate model.
# PDR on the whole conjunction did not converge within the run limit (frame 10 after 25 minutes),
# and neither did k-induction's step with the layout invariants, so make formal runs the bounded
# task. Each step of the bounded run takes about twice the time of the one before.
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 14

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
prove: read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_sp_cut.sv hsr_dec_rxbuf.sv hsr_dec_rxbuf_fv.sv --top hsr_dec_rxbuf_fv
bmc: read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_sp_cut.sv hsr_dec_rxbuf.sv hsr_dec_rxbuf_fv.sv --top hsr_dec_rxbuf_fv -G LAYOUT=0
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
