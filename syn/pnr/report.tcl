# Sign-off figures of a routed unit, written to signoff.rpt beside the flow's own reports. Every
# section starts with a line "== NAME" and every figure is "key value", so that a reader can
# refuse anything it does not know.

set report_path $::env(REPORTS_DIR)/signoff.rpt
set report [open $report_path w]

proc emit {line} {
  upvar 1 report report
  puts $report $line
}

set block [ord::get_db_block]

# DESIGN
emit "== design"
emit "name $::env(DESIGN_NAME)"
set cell_count 0
set macro_count 0
set physical_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macro_count
  } elseif {[$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]]
            || [string match "DECAP*" [$master getName]] || [string match "FILLER*" [$master getName]]} {
    incr physical_count
  } else {
    incr cell_count
  }
}
emit "cells $cell_count"
emit "macros $macro_count"
emit "physical_cells $physical_count"

# AREA
# The design area and utilization of the core, as the flow's own area report gives them.
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller]} {
    continue
  }
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
emit "== area"
emit "core_um2 [format %.1f $core_area]"
emit "cell_um2 [format %.1f $cell_area]"
emit "utilization_percent [format %.1f [expr {100.0 * $cell_area / $core_area}]]"

# TIMING
# Worst setup and hold slack at each corner, in ps, with the extracted parasitics of the final
# step.
emit "== timing"
foreach corner $::env(CORNERS) {
  emit "setup_slack_$corner [format %.1f [worst_slack -max -corner $corner]]"
  emit "hold_slack_$corner [format %.1f [worst_slack -min -corner $corner]]"
}

# Paths with negative slack go to paths_CORNER_SIDE.rpt, up to 20 of each group.
foreach corner $::env(CORNERS) {
  foreach side {max min} {
    report_checks -path_delay $side -corner $corner -slack_max 0 -group_path_count 20 \
      -endpoint_path_count 1 -fields {fanout} -format full \
      > $::env(REPORTS_DIR)/paths_${corner}_${side}.rpt
  }
}

# PORTS
# The port budgets as applied and the registered outputs, for the crossing check of the summary.
source [file join [file dirname [info script]] ports.tcl]
emit "== ports"
foreach line [port_figures $::env(REPORTS_DIR)/ports.sdc] {
  emit $line
}

# ROUTING
# A signal net with two or more pins and no wire is unrouted.
emit "== routing"
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL" || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
emit "unrouted_nets $unrouted"
close $report
