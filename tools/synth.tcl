# ARGUMENTS
set settings [dict create top "" list "" out "" sdc "" threads 1 clocks clk reset rst_n stages "" \
  in2out report]
set repeated {lib param dont_use keep path engine}
foreach name $repeated {
  dict set settings $name {}
}

if {[llength $argv] % 2 != 0} {
  error "synth.tcl: arguments come in name value pairs: $argv"
}
foreach {name value} $argv {
  if {$name in $repeated} {
    dict lappend settings $name $value
  } elseif {[dict exists $settings $name]} {
    dict set settings $name $value
  } else {
    error "synth.tcl: unknown argument $name"
  }
}
foreach name {top list out sdc lib} {
  if {[dict get $settings $name] eq ""} {
    error "synth.tcl: $name is missing"
  }
}

if {[dict get $settings in2out] ni {report fail}} {
  error "synth.tcl: in2out takes report or fail: [dict get $settings in2out]"
}

set top [dict get $settings top]
set out [dict get $settings out]
file mkdir $out

# HELPERS
proc read_text {path} {
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

proc write_text {path text} {
  set channel [open $path w]
  puts -nonewline $channel $text
  close $channel
}

# The list holds one path a line, relative to its own folder. Options in it are refused, because
# they would be read as file names here.
proc read_file_list {path} {
  set folder [file dirname $path]
  set files {}
  foreach line [split [read_text $path] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
      error "synth.tcl: option '$line' in $path is not supported"
    }
    lappend files [file join $folder $line]
  }
  return $files
}

# Patterns name instances with dots at every level and take * for any text, brackets included.
# Kept modules add a slash to the names, which is read as a dot here.
proc pattern_regexp {pattern} {
  set parts {}
  foreach part [split $pattern "*"] {
    lappend parts [regsub -all {[][\\.^$+?(){}|]} $part {\\&}]
  }
  return "^[join $parts .*]\$"
}

proc plain_name {name} {
  return [string map {/ .} $name]
}

# Endpoint lines: "Endpoint PIN, slack S, from START". Any other line that names an endpoint
# stops the run, so that no endpoint is lost to a change of format.
proc read_endpoints {path} {
  set endpoints {}
  foreach line [split [read_text $path] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> end slack start]} {
      lappend endpoints [list $end $slack $start]
    } elseif {[string match "*Endpoint*" $line]} {
      error "synth.tcl: unexpected line in $path: $line"
    }
  }
  return $endpoints
}

# SOURCES AND LIBRARIES
set sources [read_file_list [dict get $settings list]]

foreach library [dict get $settings lib] {
  read_liberty $library
}
if {[llength [dict get $settings dont_use]] > 0} {
  set_dont_use [dict get $settings dont_use]
}

# DESIGN
set read_options [list -top $top -ignore_assertions]
foreach parameter [dict get $settings param] {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options {*}$sources

set_reset_inputs {*}[dict get $settings reset]
set_design_rules -same_polarity
if {[llength [dict get $settings keep]] > 0} {
  set_keep_hierarchy -in_place {*}[dict get $settings keep]
}
set_thread_count [dict get $settings threads]

read_sdc [dict get $settings sdc]

# The inner stages guide the equivalence checker and leave the netlist as it is.
if {[dict get $settings stages] ne ""} {
  synthesize -stages [dict get $settings stages]
} else {
  synthesize
}

# NETLIST AND SUMMARY
write_netlist $out/$top.v
report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_check_types > $out/design_rules.rpt

# PATH GROUPS
# The usual split by kind of start and end. reg2reg holds flip-flops alone, paths from and to
# macros have groups of their own, and the port groups count macros as registers.
set registers [all_registers -cells]
set macros [get_cells -quiet -filter "is_macro == true" *]
set flops [delete_from_list $registers $macros]
set inputs [delete_from_list [all_inputs] [get_ports [dict get $settings clocks]]]
set outputs [all_outputs]

set groups [list \
  reg2reg [list -from $flops -to $flops] \
  in2reg [list -from $inputs -to $registers] \
  reg2out [list -from $registers -to $outputs] \
  in2out [list -from $inputs -to $outputs] \
  macro2reg [list -from $macros -to $registers] \
  reg2macro [list -from $registers -to $macros] \
  recovery [list -to [all_registers -async_pins]] \
]

set table "group\tworst_slack\tendpoints\tfailing\tendpoint\tstartpoint\n"
foreach {group options} $groups {
  report_checks {*}$options -path_count 5 > $out/group_$group.rpt
  report_checks {*}$options -format end -path_count 10000000 > $out/group_$group.end
  set endpoints [read_endpoints $out/group_$group.end]
  if {[llength $endpoints] == 0} {
    append table "$group\tnone\t0\t0\t-\t-\n"
    continue
  }
  set failing 0
  set worst [lindex $endpoints 0]
  foreach endpoint $endpoints {
    if {[lindex $endpoint 1] < 0} {
      incr failing
    }
    if {[lindex $endpoint 1] < [lindex $worst 1]} {
      set worst $endpoint
    }
  }
  lassign $worst end slack start
  append table "$group\t$slack\t[llength $endpoints]\t$failing\t$end\t$start\n"
}
write_text $out/groups.tsv $table

# INPUT TO OUTPUT
# in2out.rpt lists every pair of input and output port joined by logic alone, one per line, so
# an empty list shows that every output is cut from the inputs by a register. The group's end
# list gives each output once, with its worst input, so each input is timed on its own when an
# output is reached at all.
set in2out_pairs {}
if {[llength [read_endpoints $out/group_in2out.end]] > 0} {
  foreach input $inputs {
    report_checks -from [list $input] -to $outputs -format end -path_count 10000000 \
      > $out/in2out_one.end
    foreach endpoint [read_endpoints $out/in2out_one.end] {
      lassign $endpoint end slack start
      lappend in2out_pairs "[get_full_name $input]\t$end\t$slack"
    }
  }
  file delete $out/in2out_one.end
}
set text "input\toutput\tslack\n"
foreach pair $in2out_pairs {
  append text "$pair\n"
}
write_text $out/in2out.rpt $text
puts "in2out: [llength $in2out_pairs] input to output paths in $out/in2out.rpt"

# NAMED PATHS
# Each path is "NAME END START", patterns for the endpoint pin and the start cell or port. The
# list of all endpoints holds only the worst start of each, so a path with a start pattern is
# timed again from its own starts. The worst endpoint is reported in full.
report_checks -format end -path_count 10000000 > $out/endpoints.rpt
set all_endpoints [read_endpoints $out/endpoints.rpt]

set start_objects {}
foreach object [concat $flops $macros $inputs] {
  lappend start_objects [list [plain_name [get_full_name $object]] $object]
}

set table "path\tworst_slack\tendpoints\tfailing\tendpoint\tstartpoint\n"
foreach path [dict get $settings path] {
  lassign $path name end_pattern start_pattern
  set end_regexp [pattern_regexp $end_pattern]
  if {$start_pattern eq "*"} {
    set endpoints $all_endpoints
  } else {
    set start_regexp [pattern_regexp $start_pattern]
    set starts {}
    foreach start_object $start_objects {
      if {[regexp $start_regexp [lindex $start_object 0]]} {
        lappend starts [lindex $start_object 1]
      }
    }
    set endpoints {}
    if {[llength $starts] > 0} {
      report_checks -from $starts -format end -path_count 10000000 > $out/path_$name.end
      set endpoints [read_endpoints $out/path_$name.end]
    }
  }

  set count 0
  set failing 0
  set worst {}
  foreach endpoint $endpoints {
    lassign $endpoint end slack start
    if {![regexp $end_regexp [plain_name $end]]} {
      continue
    }
    incr count
    if {$slack < 0} {
      incr failing
    }
    if {$worst eq {} || $slack < [lindex $worst 1]} {
      set worst $endpoint
    }
  }
  if {$count == 0} {
    append table "$name\tnone\t0\t0\t-\t-\n"
    write_text $out/path_$name.rpt "no timed endpoint fits $end_pattern from $start_pattern\n"
    continue
  }
  lassign $worst end slack start
  append table "$name\t$slack\t$count\t$failing\t$end\t$start\n"
  report_checks -from [list $start] -to [list $end] > $out/path_$name.rpt
}
write_text $out/paths.tsv $table

# CELLS BY MODULE
set macro_types {}
foreach macro $macros {
  set type [get_property $macro ref_name]
  if {$type ni $macro_types} {
    lappend macro_types $type
  }
}

set module_cells [dict create]
set module_lines {}
set module {}
foreach line [split [read_text $out/cells.rpt] "\n"] {
  if {[regexp {^=== (.+) ===$} $line -> module]} {
    dict set module_cells $module [dict create cells 0 area 0 macros 0 macro_area 0 children 0]
  } elseif {$module ne "" && [regexp {^\s+(\d+)\s+([0-9.]+)\s+cells$} $line -> count area]} {
    dict set module_cells $module cells $count
    dict set module_cells $module area $area
  } elseif {$module ne "" && [regexp {^\s+(\d+)\s+-\s+(\S+)$} $line -> count type]} {
    lappend module_lines [list $module $count $type]
  } elseif {$module ne "" && [regexp {^\s+(\d+)\s+([0-9.]+)\s+(\S+)$} $line -> count area type]} {
    if {$type in $macro_types} {
      dict set module_cells $module macros [expr {[dict get $module_cells $module macros] + $count}]
      dict set module_cells $module macro_area \
        [expr {[dict get $module_cells $module macro_area] + $area}]
    }
  }
}

foreach entry $module_lines {
  lassign $entry module count type
  if {[dict exists $module_cells $type]} {
    dict set module_cells $module children [expr {[dict get $module_cells $module children] + $count}]
  }
}

set whole [expr {[dict exists $module_cells "design hierarchy"] ? "design hierarchy" : $top}]
set figures [dict get $module_cells $whole]
write_text $out/top.tsv [format "top\tcells\tarea_um2\tmacros\tmacro_area_um2\n%s\t%d\t%.3f\t%d\t%.3f\n" \
  $top [dict get $figures cells] [dict get $figures area] [dict get $figures macros] \
  [dict get $figures macro_area]]

# ENGINES
# Each engine is "NAME PREFIX": the cells of the kept instances whose names begin with PREFIX,
# from the cell report and the instances of the netlist. A kept module inside a kept module is
# listed under its full name, and the cell report's count of its parent, which holds it as one
# cell, is taken without it.
set instances {}
set children [dict create]
set parent {}
foreach line [split [read_text $out/$top.v] "\n"] {
  if {[regexp {^module\s+\\?([^\s(]+)} $line -> parent]} {
    continue
  }
  if {[regexp {^\s*(\S+)\s+\\?(\S+)\s+\($} $line -> type instance]} {
    if {[dict exists $module_cells $type] && $type ne $top} {
      if {$parent eq $top} {
        lappend instances [list $instance $type]
      } else {
        dict lappend children $parent [list $instance $type]
      }
    }
  }
}

proc expand_instance {instance type children} {
  set rows [list [list $instance $type]]
  if {[dict exists $children $type]} {
    foreach child [lsort -index 0 [dict get $children $type]] {
      lassign $child child_name child_type
      lappend rows {*}[expand_instance "$instance.$child_name" $child_type $children]
    }
  }
  return $rows
}

set table "engine\tinstance\tmodule\tcells\tarea_um2\tmacros\tmacro_area_um2\n"
foreach engine [dict get $settings engine] {
  lassign $engine name prefix
  set total [dict create cells 0 area 0 macros 0 macro_area 0]
  foreach instance [lsort -index 0 $instances] {
    lassign $instance instance_name type
    if {[string first $prefix $instance_name] != 0} {
      continue
    }
    foreach row [expand_instance $instance_name $type $children] {
      lassign $row row_name row_type
      set figures [dict get $module_cells $row_type]
      dict set figures cells [expr {[dict get $figures cells] - [dict get $figures children]}]
      append table "$name\t$row_name\t$row_type"
      foreach key {cells area macros macro_area} {
        append table "\t[dict get $figures $key]"
        dict set total $key [expr {[dict get $total $key] + [dict get $figures $key]}]
      }
      append table "\n"
    }
  }
  append table [format "%s\ttotal\t-\t%d\t%.3f\t%d\t%.3f\n" $name [dict get $total cells] \
    [dict get $total area] [dict get $total macros] [dict get $total macro_area]]
}
write_text $out/engines.tsv $table

# A path from an input to an output fails the run when the caller asks for registered ports. The
# reports above are written first, so the path can be read.
if {[dict get $settings in2out] eq "fail" && [llength $in2out_pairs] > 0} {
  error "synth.tcl: [llength $in2out_pairs] input to output paths, listed in $out/in2out.rpt"
}
