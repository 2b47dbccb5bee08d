[options]
mode bmc
depth 12

[engines]
smtbmc boolector

[script]
read_slang hsr_pkg.sv hsr_ram_pkg.sv hsr_ram_1r1w.sv hsr_enc_balance.sv hsr_enc_balance_fv.sv --top hsr_enc_balance_fv -G DEPTH=2
prep -top hsr_enc_balance_fv

[files]
rtl/hsr_pkg.sv
rtl/hsr_ram_pkg.sv
rtl/hsr_ram_1r1w.sv
rtl/hsr_enc_balance.sv
formal/hsr_enc_balance_fv.sv
