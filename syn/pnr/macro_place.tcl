# Register-file macros in two columns at the left and right core edges, pins facing the middle.

# The macros carry their pins on one short edge, each pin 24 nm from the end of a supply rail on
# M4. Where the automatic placer left only a narrow channel in front of those pins, the router could
# not escape them and ended with spacing faults on M4. Facing the open core lets every pin leave
# straight along its own M4 track.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
set macro_gap [lindex $::env(MACRO_PLACE_HALO) 1]

# The router found clean access to these pins only at some offsets of the macro to the routing
# tracks, which repeat every 144 nm (the least common multiple of the 36 nm and 48 nm pitches). Each
# column is moved inward to the offset that routed clean in a trial (18 nm for the mirrored macros
# on the left, 46 nm for those on the right).
set track_period 144
set offset_left 18
set offset_right 46

proc snap_up {position offset} {
  upvar 1 dbu dbu track_period period
  set units [expr {round($position * $dbu)}]
  set units [expr {$units + (($offset - $units) % $period + $period) % $period}]
  return [expr {$units / double($dbu)}]
}

proc snap_down {position offset} {
  upvar 1 dbu dbu track_period period
  set units [expr {round($position * $dbu)}]
  set units [expr {$units - (($units - $offset) % $period + $period) % $period}]
  return [expr {$units / double($dbu)}]
}

set macros {}
foreach inst [find_macros] {
  lappend macros [list [$inst getName] $inst]
}

set level 0
set column 0
foreach entry [lsort -index 0 $macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [expr {[$master getWidth] / double($dbu)}]
  set height [expr {[$master getHeight] / double($dbu)}]
  set y [expr {$core_bottom + $level * ($height + $macro_gap)}]
  if {$y + $height > $core_top} {
    error "macro [$inst getName] does not fit in the core: top at [expr {$y + $height}] um, core top at $core_top um"
  }

  # LEFT COLUMN MIRRORED, RIGHT COLUMN AS DRAWN
  if {$column == 0} {
    place_macro -macro_name [$inst getName] -location [list [snap_up $core_left $offset_left] $y] \
      -orientation MY
    set column 1
  } else {
    place_macro -macro_name [$inst getName] \
      -location [list [snap_down [expr {$core_right - $width}] $offset_right] $y] -orientation R0
    set column 0
    incr level
  }
}
