# Unbounded k-induction. The module has no parameters, so one task covers both builds.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang hsr_pkg.sv hsr_rate_ctrl.sv mutant.sv M06.sv --top hsr_rate_ctrl_miter --no-implicit-memories
prep -top hsr_rate_ctrl_miter
flatten
opt -fast

[files]
{root}/rtl/hsr_pkg.sv
{root}/rtl/hsr_rate_ctrl.sv
{mutant}
{root}/dv/mutants/equiv/M06.sv
