# SLACK BY CORNER
# The flow's own summary merges the corners, so setup and hold are reported
# again for each corner on the final extracted parasitics.
set channel [open $::env(REPORTS_DIR)/6_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $channel [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" \
    $corner \
    [sta::worst_slack -corner $corner -max] [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] [sta::total_negative_slack -corner $corner -min]]
}

# UNROUTED NETS
# A signal net with two or more pins and no wire after detailed route.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted_nets $unrouted"

# CELLS
# Fill and tap cells are left out, so the count compares with synthesis.
set physical {}
foreach master [find_physical_only_masters] {
  dict set physical $master 1
}
set cells 0
set area 0
foreach instance [[ord::get_db_block] getInsts] {
  set master [$instance getMaster]
  if {![dict exists $physical [$master getName]]} {
    incr cells
    set area [expr {$area + [$master getWidth] * [$master getHeight]}]
  }
}
set microns [[ord::get_db_block] getDbUnitsPerMicron]
puts $channel "cells $cells"
puts $channel [format "area %.1f" [expr {double($area) / ($microns * $microns)}]]
close $channel
