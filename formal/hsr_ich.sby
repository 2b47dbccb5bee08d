[tasks]
history
order
lag

[options]
history: mode bmc
history: depth 12
order: mode prove
order: depth 4
lag: mode bmc
lag: depth 12

[engines]
history: smtbmc yices
order: smtbmc boolector
lag: smtbmc yices

[script]
history: read_slang hsr_pkg.sv hsr_ich.sv hsr_ich_fv.sv --top hsr_ich_fv -G ORDER=0
order: read_slang hsr_pkg.sv hsr_ich.sv hsr_ich_fv.sv --top hsr_ich_fv -G ORDER=1
lag: read_slang hsr_pkg.sv hsr_ich.sv hsr_ich_fv.sv --top hsr_ich_fv -G LAG=1
prep -top hsr_ich_fv

[files]
rtl/hsr_pkg.sv
rtl/hsr_ich.sv
formal/hsr_ich_fv.sv
