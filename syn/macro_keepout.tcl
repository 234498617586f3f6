# M5 keepout along macro pin edges

# A unit's macros are placed by the macro placer, so their pin edges are
# found from the placed pins. The RAM macros have all signal pins on M4 in one
# vertical line, and a via from each pin up to M5 shorts its neighbours on the
# same M5 track. Blocking M5 over that line leaves every pin on M4.

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set keepout_layer [[ord::get_db_tech] findLayer M5]
set pin_keepout [expr {round(0.096 * $dbu)}]
set line_width [expr {round(0.1 * $dbu)}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Find the line of signal pins
  set pin_lx {}
  set pin_ux {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    set box [$iterm getBBox]
    if {$pin_lx eq "" || [$box xMin] < $pin_lx} {
      set pin_lx [$box xMin]
    }
    if {$pin_ux eq "" || [$box xMax] > $pin_ux} {
      set pin_ux [$box xMax]
    }
  }
  if {$pin_lx eq ""} {
    continue
  }
  if {$pin_ux - $pin_lx > $line_width} {
    puts "macro_keepout: [$inst getName] has no single vertical pin line, left as placed"
    continue
  }

  # Block M5 over the line
  set box [$inst getBBox]
  odb::dbObstruction_create $block $keepout_layer [expr {$pin_lx - $pin_keepout}] [$box yMin] \
    [expr {$pin_ux + $pin_keepout}] [$box yMax]
  puts [format "macro_keepout: M5 blocked at x %.3f um beside %s" \
    [expr {double($pin_lx) / $dbu}] [$inst getName]]
}
