foreach library $::env(LIB_FILES) {
  read_liberty $library
}
read_verilog $::env(SYNTH_NETLIST_FILES)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

source [file join [file dirname [info script]] ports.tcl]

set report [open $::env(REPORTS_DIR)/ports.rpt w]
puts $report "== design"
puts $report "name $::env(DESIGN_NAME)"
puts $report "== ports"
foreach line [port_figures $::env(REPORTS_DIR)/ports.sdc] {
  puts $report $line
}
close $report
