# Usage: sta -no_splash -exit syn/timing.tcl, with TIMING_LIBS, TIMING_NETLIST,
# TIMING_TOP, TIMING_SDC and TIMING_REPORTS in the environment.

# READ
if {[llength $::env(TIMING_LIBS)] == 0} {
  error "timing: no slow-corner libraries"
}
foreach library $::env(TIMING_LIBS) {
  read_liberty $library
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
set pre_layout 1
read_sdc $::env(TIMING_SDC)
set reports $::env(TIMING_REPORTS)
file mkdir $reports

# SUMMARY
set channel [open $reports/summary.rpt w]
puts $channel "clock_period [get_property [get_clocks clk] period]"
puts $channel "worst_slack [format %.1f [worst_slack -max]]"
puts $channel "total_negative_slack [format %.1f [total_negative_slack -max]]"
puts $channel "registers [llength [all_registers -cells]]"
close $channel
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -format end > $reports/worst_endpoints.rpt
check_setup -verbose > $reports/check_setup.rpt

# ENDPOINTS BY UNIT
# A path belongs to the unit that captures it. Lanes are one group over
# all their instances, and flops left at the top level join the output
# ports in the top group.
set units {kok_sequencer kok_rename kok_rob kok_issue kok_lane kok_xlu kok_vlsu kok_lbuf}
foreach unit $units {
  set prefixes($unit) {}
}
foreach cell [get_cells *] {
  set unit [lindex [split [get_property $cell ref_name] "\$"] 0]
  if {[lsearch -exact $units $unit] >= 0} {
    lappend prefixes($unit) "[get_full_name $cell]/"
  }
}

foreach unit $units {
  set endpoints($unit) {}
}
set endpoints(top) [all_outputs]
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set owner top
  foreach unit $units {
    foreach prefix $prefixes($unit) {
      if {[string equal -length [string length $prefix] $prefix $name]} {
        set owner $unit
        break
      }
    }
    if {$owner ne "top"} {
      break
    }
  }
  lappend endpoints($owner) $pin
}

# PATHS BY UNIT
foreach group [concat $units top] {
  set channel [open $reports/unit_$group.rpt w]
  puts $channel "unit $group"
  if {$group eq "top"} {
    puts $channel "instances 1"
  } else {
    puts $channel "instances [llength $prefixes($group)]"
  }
  puts $channel "endpoints [llength $endpoints($group)]"
  set violating 0
  set negative 0.0
  foreach pin $endpoints($group) {
    set slack [get_property $pin slack_max]
    if {$slack < 0} {
      incr violating
      set negative [expr {$negative + $slack}]
    }
  }
  puts $channel "violating_endpoints $violating"
  puts $channel "negative_slack [format %.1f $negative]"
  close $channel
  if {[llength $endpoints($group)] > 0} {
    report_checks -path_delay max -to $endpoints($group) -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout} -digits 1 >> $reports/unit_$group.rpt
  }
}
