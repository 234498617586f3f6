# Layout figures and checks

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(CK_STAGE)
set stage_files {
  floorplan 2_floorplan
  place 3_place
  cts 4_cts
  grt 5_1_grt
  route 5_route
  finish 6_final
}
if {![dict exists $stage_files $stage]} {
  puts "pnr: no report for stage $stage"
  exit 1
}
set stem [dict get $stage_files $stage]
set routed [expr {$stage eq "route" || $stage eq "finish"}]
set failures {}

# Load the last layout of the stage
load_design $stem.odb $stem.sdc
if {[sta::find_clock clk] ne "NULL" && $stage ni {floorplan place}} {
  set_propagated_clock [all_clocks]
}

# Load the wires of the stage
# Before detailed routing the global routes or the placement stand in for
# the wires, so the slacks of such a stage are estimates.
set spef $::env(RESULTS_DIR)/6_final.spef
if {$stage eq "finish" && [file exists $spef]} {
  read_spef $spef
  set wires "extracted"
} elseif {$routed} {
  define_process_corner -ext_model_index 0 X
  if {[catch {extract_parasitics -ext_model_file $::env(RCX_RULES)} message]} {
    puts "pnr: extraction refused the layout: $message"
    lappend failures "extraction refused the layout"
    estimate_parasitics -global_routing
    set wires "global route estimate, not extracted"
  } else {
    set wires "extracted"
  }
} elseif {$stage eq "grt"} {
  estimate_parasitics -global_routing
  set wires "global route estimate"
} else {
  estimate_parasitics -placement
  set wires "placement estimate"
}

# Report die, core and cell area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_x [expr {double([$die dx]) / $dbu}]
set die_y [expr {double([$die dy]) / $dbu}]
puts [format "pnr: die %.2f x %.2f um, %.0f um2" $die_x $die_y [expr {$die_x * $die_y}]]
set instances [$block getInsts]
set cells 0
set macros 0
foreach inst $instances {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master getType] eq "CORE"} {
    incr cells
  }
}
puts "pnr: $cells standard cells and $macros macros"
sta::with_output_to_variable area_text {report_design_area}
if {![regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $area_text -> area utilisation]} {
  puts "pnr: unparsed area report: [string trim $area_text]"
  exit 1
}
puts "pnr: cell area $area um2, utilisation $utilisation%"

# Report worst setup and hold slack at each corner
# Recovery and removal count as setup and hold, and are also shown alone.
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check min_max} {setup max hold min} {
    set slack [sta::worst_slack_scene $scene $min_max]
    if {abs($slack) > 1e6} {
      puts "pnr: $corner $check has no timed path"
      exit 1
    }
    set slack_ps [sta::format_time $slack 1]
    puts "pnr: $corner $check worst slack $slack_ps ps ($wires)"

    # Show the reset checks
    set reset_check [dict get {max recovery min removal} $min_max]
    sta::with_output_to_variable reset_text {
      report_checks -path_group asynchronous -path_delay $min_max -corner $corner -digits 1
    }
    if {[regexp {(-?[0-9.]+)\s+slack \((MET|VIOLATED)\)} $reset_text -> reset_slack]} {
      puts "pnr: $corner $reset_check worst slack $reset_slack ps"
    } elseif {[string match "*No paths found*" $reset_text] && [llength [get_ports -quiet rst_n]] == 0} {
      puts "pnr: $corner $reset_check not checked, the top has no reset"
    } else {
      puts "pnr: no $reset_check check found at $corner"
      exit 1
    }
    if {$slack < 0} {
      lappend failures "$corner $check slack $slack_ps ps"

      # Name the worst failing path, with the whole path in the reports folder
      set path_report $::env(REPORTS_DIR)/ck_${stage}_${corner}_${check}.rpt
      report_checks -path_delay $min_max -corner $corner -group_path_count 5 -sort_by_slack \
        -fields {slew cap fanout} -digits 1 > $path_report
      set handle [open $path_report r]
      while {[gets $handle line] >= 0} {
        if {[regexp {^(Startpoint|Endpoint): } $line]} {
          puts "pnr:   $line"
        }
        if {[regexp {slack \((MET|VIOLATED)\)} $line]} {
          puts "pnr:   [string trim $line]"
          break
        }
      }
      close $handle
    }
  }
}

# Count routing faults
if {$routed} {
  set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
  if {![file exists $drc_report]} {
    puts "pnr: $drc_report is missing"
    exit 1
  }
  set violations 0
  set kinds [dict create]
  set kind ""
  set handle [open $drc_report r]
  while {[gets $handle line] >= 0} {
    set line [string trim $line]
    if {[regexp {^violation type: (.+)$} $line -> kind]} {
      incr violations
    } elseif {[regexp {on Layer (\S+)$} $line -> layer] && $kind ne ""} {
      dict incr kinds "$kind on $layer"
    } elseif {$line ne "" && ![regexp {^(srcs:|congestion information:|bbox =|comment:)} $line]} {
      puts "pnr: unparsed line in $drc_report: $line"
      exit 1
    }
  }
  close $handle
  puts "pnr: $violations routing DRC violations"
  dict for {where count} $kinds {
    puts "pnr:   $count $where"
  }
  if {$violations > 0} {
    lappend failures "$violations DRC violations"
  }

  set open_nets 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    if {[$net getWire] eq "NULL"} {
      incr open_nets
    }
  }
  puts "pnr: $open_nets signal nets without wires"
  if {$open_nets > 0} {
    lappend failures "$open_nets unrouted nets"
  }
} else {
  lappend failures "stopped at $stage, routing and DRC not checked"
}

# Pass only a routed layout with every check met
if {[llength $failures] > 0} {
  foreach failure $failures {
    puts "pnr: FAIL $failure"
  }
  exit 1
}
puts "pnr: every net routed, no DRC violation, no negative slack"
