# UNIT HIERARCHY
# Units stay separate modules through synthesis so that their cells and
# paths can be reported per unit. The frontend names every elaborated
# module after its instance (kok_rob$kok_vpu.u_rob), and each lane is its
# own specialization because of its lane index.
set modules [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]
foreach unit {kok_sequencer kok_rename kok_rob kok_issue kok_lane kok_xlu kok_vlsu kok_lbuf} {
  set kept 0
  foreach module $modules {
    if {$module eq $unit || [string match "$unit\$*" $module]} {
      setattr -mod -set keep_hierarchy 1 $module
      incr kept
    }
  }
  if {$kept == 0 && $::env(DESIGN_NAME) eq "kok_vpu"} {
    error "keep_units: no module for unit $unit"
  }
}
