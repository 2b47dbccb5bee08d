# An output leaves a register when only buffers and inverters lie between the port and a flop or
# a macro.
proc port_registered {port} {
  set net [get_nets -quiet -of_objects $port]
  while {$net ne ""} {
    set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $drivers] != 1} {
      return 0
    }
    set cell [get_cells -of_objects $drivers]
    if {[get_property $cell is_sequential] || [get_property $cell is_macro]} {
      return 1
    }
    if {!([get_property $cell is_buffer] || [get_property $cell is_inverter])} {
      return 0
    }
    set net [get_nets -quiet -of_objects [get_pins -of_objects $cell -filter "direction == input"]]
  }
  return 0
}

# Lines "key value": the shortest clock period, and for each port (bus bits together) the least
# maximum delay, the greatest minimum delay and, for outputs, whether every bit is registered.
# The delays are read back from the constraints that the timer writes, so they are the ones
# applied, whatever set them.
proc port_figures {sdc_path} {
  write_sdc -no_timestamp $sdc_path
  set channel [open $sdc_path r]
  set text [read $channel]
  close $channel

  set period {}
  foreach clock [all_clocks] {
    set clock_period [get_property $clock period]
    if {$period eq {} || $clock_period < $period} {
      set period $clock_period
    }
  }
  set figures [dict create]
  foreach line [split $text "\n"] {
    if {![regexp {^set_(input|output)_delay (-?[0-9.]+) .*\[get_ports \{([^\}]+)\}\]$} $line -> \
        direction delay ports]} {
      continue
    }
    set sides {}
    if {![regexp { -min( |$)} $line]} {
      lappend sides max
    }
    if {![regexp { -max( |$)} $line]} {
      lappend sides min
    }
    foreach port $ports {
      regsub {\[.*} $port {} name
      foreach side $sides {
        set key ${direction}_${side}_$name
        if {![dict exists $figures $key]
            || ($side eq "max" && $delay < [dict get $figures $key])
            || ($side eq "min" && $delay > [dict get $figures $key])} {
          dict set figures $key $delay
        }
      }
    }
  }

  foreach port [all_outputs] {
    regsub {\[.*} [get_full_name $port] {} name
    set key output_registered_$name
    if {![dict exists $figures $key] || [dict get $figures $key]} {
      dict set figures $key [port_registered $port]
    }
  }

  set lines [list "clock_period [format %.1f $period]"]
  foreach key [lsort [dict keys $figures]] {
    set value [dict get $figures $key]
    if {![string match output_registered_* $key]} {
      set value [format %.1f $value]
    }
    lappend lines "$key $value"
  }
  return $lines
}
