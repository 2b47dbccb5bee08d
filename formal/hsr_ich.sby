[tasks]
history
order

[options]
history: mode bmc
history: depth 12
order: mode prove
order: depth 4

[engines]
history: smtbmc yices
order: smtbmc boolector

[script]
history: read_slang hsr_pkg.sv hsr_ich.sv hsr_ich_fv.sv --top hsr_ich_fv -G ORDER=0
order: read_slang hsr_pkg.sv hsr_ich.sv hsr_ich_fv.sv --top hsr_ich_fv -G ORDER=1
prep -top hsr_ich_fv

[files]
rtl/hsr_pkg.sv
rtl/hsr_ich.sv
formal/hsr_ich_fv.sv
