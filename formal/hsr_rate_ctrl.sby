[tasks]
coarse
free

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
coarse: read_slang hsr_pkg.sv hsr_rate_ctrl.sv hsr_rate_ctrl_fv.sv --top hsr_rate_ctrl_fv -G WIDTH=10 -G BPP_X16=135 -G MODEL=185 -G INIT=30 -G WORST=155 -G FLUSH=12
free: read_slang hsr_pkg.sv hsr_rate_ctrl.sv hsr_rate_ctrl_fv.sv --top hsr_rate_ctrl_fv -G WIDTH=12 -G BPP_X16=288 -G MODEL=140 -G INIT=40 -G WORST=100 -G FLUSH=20
prep -top hsr_rate_ctrl_fv

[files]
rtl/hsr_pkg.sv
rtl/hsr_rate_ctrl.sv
formal/hsr_rate_ctrl_fv.sv
