# Macro placement of the receive engine

# Every RAM macro has its pins on the M4 edge at x = 0. Each macro is placed
# with that edge facing open rows, never another macro, because the pins of
# two facing macros left too few tracks between them for the router. Origins
# sit on the 0.048 um M4 track grid, so every pin lies on an M4 track.
#
# M5 is blocked along each pin edge. The register file pins are 0.144 um
# apart, one above the other, and a via from each pin up to M5 shorted its
# neighbours on the same M5 track and came too close to the macro's own M4.
# Without M5 the router leaves every pin on M4, away from the macro.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $dbu}]
set core_ly [expr {double([$core yMin]) / $dbu}]
set core_ux [expr {double([$core xMax]) / $dbu}]
set core_uy [expr {double([$core yMax]) / $dbu}]
set track_pitch 0.048
set column_gap 3.84
set pin_width 0.024
set pin_keepout 0.096
set keepout_layer [[ord::get_db_tech] findLayer M5]

# Round a coordinate onto the track grid
proc ck_snap {value pitch direction} {
  set steps [expr {$value / $pitch}]
  if {$direction eq "up"} {
    set steps [expr {ceil($steps - 1e-6)}]
  } else {
    set steps [expr {floor($steps + 1e-6)}]
  }
  return [format %.3f [expr {$steps * $pitch}]]
}

# Collect the macros of each unit
set groups {align fft chest bins out}
set patterns {
  align u_align_buffer*
  fft g_fft*
  chest u_chest*
  bins u_bin_store*
  out u_out_buffer*
}
foreach group $groups {
  set members($group) {}
}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  set found 0
  foreach group $groups {
    if {[string match [dict get $patterns $group] $name]} {
      lappend members($group) $inst
      set found 1
      break
    }
  }
  if {!$found} {
    error "macro_place: no column for macro $name"
  }
}
foreach group $groups {
  set members($group) [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $members($group)]
  puts "macro_place: [llength $members($group)] macros in group $group"
}

# Stack macros in one column from the middle of the core height
# x is the column's left edge, orient R0 turns the pins west and MY east, and
# direction rounds the column onto the grid away from the core edge it meets.
proc ck_place_column {insts x orient direction} {
  global core_ly core_uy track_pitch column_gap dbu pin_width pin_keepout keepout_layer block
  set height 0.0
  foreach inst $insts {
    set height [expr {$height + double([[$inst getMaster] getHeight]) / $dbu + $column_gap}]
  }
  set height [expr {$height - $column_gap}]
  if {$height > $core_uy - $core_ly} {
    error "macro_place: a column of [format %.1f $height] um is taller than the core"
  }
  set y [ck_snap [expr {($core_ly + $core_uy - $height) / 2}] $track_pitch up]
  foreach inst $insts {
    set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
    set macro_height [expr {double([[$inst getMaster] getHeight]) / $dbu}]

    # Find the pin edge in either orientation
    if {$orient eq "MY"} {
      set pin_x [ck_snap [expr {$x + $width - $pin_width}] $track_pitch $direction]
      set left [expr {$pin_x + $pin_width - $width}]
    } else {
      set left [ck_snap $x $track_pitch $direction]
      set pin_x $left
    }
    $inst setOrient $orient
    $inst setLocation [expr {round($left * $dbu)}] [expr {round($y * $dbu)}]
    $inst setPlacementStatus FIRM
    puts [format "macro_place: %s at %.3f %.3f %s" [$inst getName] $left $y $orient]

    # Block M5 over the pin edge
    set keepout_lx [expr {round(($pin_x - $pin_keepout) * $dbu)}]
    set keepout_ux [expr {round(($pin_x + $pin_width + $pin_keepout) * $dbu)}]
    odb::dbObstruction_create $block $keepout_layer $keepout_lx [expr {round($y * $dbu)}] \
      $keepout_ux [expr {round(($y + $macro_height) * $dbu)}]
    set y [ck_snap [expr {$y + $macro_height + $column_gap}] $track_pitch up]
  }
}

# Place the alignment buffer and FFT west, pins east
ck_place_column [concat $members(align) $members(fft)] $core_lx MY up

# Place the symbol buffer and channel estimate east, pins west
set east_width [expr {double([[[lindex $members(out) 0] getMaster] getWidth]) / $dbu}]
ck_place_column [concat $members(chest) $members(out)] [expr {$core_ux - $east_width}] R0 down

# Place the bin store back to back in the middle
# Two columns share their pinless edges, so their pins face west and east.
set bins_width [expr {double([[[lindex $members(bins) 0] getMaster] getWidth]) / $dbu}]
set middle [expr {($core_lx + $core_ux) / 2}]
set half [expr {[llength $members(bins)] / 2}]
ck_place_column [lrange $members(bins) 0 [expr {$half - 1}]] [expr {$middle - $bins_width - 0.48}] R0 down
ck_place_column [lrange $members(bins) $half end] [expr {$middle + 0.48}] MY up
