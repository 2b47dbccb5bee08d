`verilator_config
// The package and the units of other owners are linted in their own folders.
lint_off -rule UNUSEDPARAM -file "*/rtl/hsr_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/rtl/hsr_ram_pkg.sv"
lint_off -file "*/rtl/hsr_fifo.sv"
lint_off -file "*/rtl/hsr_fifo_chk.sv"
lint_off -file "*/rtl/hsr_ram_sp.sv"
lint_off -file "*/rtl/hsr_ram_sp_chk.sv"
lint_off -file "*/rtl/hsr_rate_ctrl.sv"
lint_off -file "*/rtl/hsr_rate_ctrl_chk.sv"
lint_off -file "*/rtl/macro_models/*"
