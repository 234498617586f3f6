# Synthesis of one top at the slow corner
#   argv: top file_list sdc output_folder

set top [lindex $argv 0]
set file_list [lindex $argv 1]
set sdc [lindex $argv 2]
set out [lindex $argv 3]
file mkdir $out

# Read the cell libraries, standard cells first and macros last
foreach lib $::env(CK_SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use [list *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*]
set_thread_count $::env(CK_SYNTH_THREADS)

# Read the design from its file list
set sources {}
set fh [open $file_list r]
while {[gets $fh line] >= 0} {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "+define+*" $line]} {
    foreach define [lrange [split $line "+"] 2 end] {
      if {$define ne ""} {
        read_rtl -define $define
      }
    }
    continue
  }
  lappend sources $line
}
close $fh

# Leave the named modules as black boxes when asked
# A box is written by a name for each set of parameters, since the netlist
# can't carry the configuration struct.
if {[info exists ::env(CK_SYNTH_BLACKBOXES)]} {
  foreach module $::env(CK_SYNTH_BLACKBOXES) {
    read_rtl -blackbox $module -boxes_by_parameters
  }
}
read_rtl -top $top -ignore_assertions $sources

# Keep the units apart so that each reports its own paths
set_keep_hierarchy -min_size 200

# Keep the named modules apart when asked
if {[info exists ::env(CK_SYNTH_KEEP)]} {
  foreach module $::env(CK_SYNTH_KEEP) {
    set_keep_hierarchy $module
  }
}
set_design_rules -same_polarity

link_design $top

# Read the constraints as before placement
# The constraints leave the reset out of timing when ck_before_placement
# exists, because the reset net is not buffered until the layout.
set ck_before_placement 1
read_sdc $sdc

# Aim synthesis a tenth of the period early
# The netlist timing below counts every wire by its fanout and leaves wide
# nets unbuffered, which the layout estimate that synthesis builds for does
# not. Without this derate, paths that the estimate met missed the clock in
# the netlist timing by up to 180 ps.
set_layout_estimate -figures {derate 0.1}

# Keep the inner stages for the equivalence checker when asked
if {[info exists ::env(CK_SYNTH_STAGES)] && $::env(CK_SYNTH_STAGES) ne ""} {
  synthesize -effort medium -stages $::env(CK_SYNTH_STAGES)
} else {
  synthesize -effort medium
}
write_verilog $out/$top.v

# Report area and timing
report_design_area > $out/area.rpt
stat > $out/cells.rpt
report_checks -path_count 20 -group_path_count 5 -digits 3 > $out/timing.rpt
report_checks -path_count 1000000 -group_path_count 1000000 -format end -digits 3 > $out/endpoints.rpt
report_wns -digits 3 > $out/wns.rpt
report_tns -digits 3 > $out/tns.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/drv.rpt
puts "synth: $top done, reports in $out"
