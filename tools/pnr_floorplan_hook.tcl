# Layout hook after the floorplan

# Keep virtual port clocks on the tree
# The router gives each virtual clock of port delays the arrival of the
# block's own tree as its latency, at this and every later step, so that a
# block's ports are timed as its neighbours on the same tree would drive and
# load them. A block without a virtual clock is left as it is.
set virtual_clocks {}
foreach clock [all_clocks] {
  if {[get_property $clock is_virtual]} {
    lappend virtual_clocks [get_name $clock]
  }
}
if {[llength $virtual_clocks] > 0} {
  align_virtual_clocks -follow
}
