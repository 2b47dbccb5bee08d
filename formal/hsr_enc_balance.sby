[tasks]
occupancy
order

[options]
occupancy: mode prove
occupancy: depth 6
order: mode bmc
order: depth 12

[engines]
occupancy: smtbmc yices
order: smtbmc --stbv bitwuzla

[script]
occupancy: read_slang hsr_pkg.sv hsr_ram_1r1w_cut.sv hsr_enc_balance.sv hsr_enc_balance_fv.sv --top hsr_enc_balance_fv -G DEPTH=192 -G ORDER=0
order: read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_1r1w.sv hsr_enc_balance.sv hsr_enc_balance_fv.sv --top hsr_enc_balance_fv -G DEPTH=4
prep -top hsr_enc_balance_fv

[files]
rtl/hsr_pkg.sv
rtl/hsr_ram_pkg.sv
rtl/hsr_ram_1r1w.sv
formal/hsr_ram_1r1w_cut.sv
rtl/hsr_enc_balance.sv
formal/hsr_enc_balance_fv.sv
