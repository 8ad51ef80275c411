# Usage: sta -no_splash -exit syn/timing.tcl, with TIMING_LIBS, TIMING_LIBS_FAST,
# TIMING_NETLISTS, TIMING_TOP, TIMING_SDC and TIMING_REPORTS in the environment.

# READ
# A netlist that a failed synthesis did not write is listed in the summary,
# and its instances are linked as black boxes so the other units are still
# timed. The netlists are mapped to the slow-corner cells, and the fast
# corner reads the same cell names from its own libraries.
define_corners slow fast
foreach {corner variable} {slow TIMING_LIBS fast TIMING_LIBS_FAST} {
  if {[llength $::env($variable)] == 0} {
    error "timing: no $corner-corner libraries"
  }
  foreach library $::env($variable) {
    read_liberty -corner $corner $library
  }
}
set missing {}
foreach netlist $::env(TIMING_NETLISTS) {
  if {[file exists $netlist]} {
    read_verilog $netlist
  } else {
    lappend missing $netlist
  }
}
link_design $::env(TIMING_TOP)
set pre_layout 1
read_sdc $::env(TIMING_SDC)
set reports $::env(TIMING_REPORTS)
file mkdir $reports

# SUMMARY
set channel [open $reports/summary.rpt w]
foreach netlist $missing {
  puts $channel "missing_netlist $netlist"
}
puts $channel "clock_period [get_property [get_clocks clk] period]"
puts $channel "worst_slack [format %.1f [worst_slack -max -corner slow]]"
puts $channel "total_negative_slack [format %.1f [total_negative_slack -max -corner slow]]"
puts $channel "registers [llength [all_registers -cells]]"
# Paths that start at a flop, leaving out the input ports and their budget.
set internal [find_timing_paths -path_delay max -corner slow \
  -from [all_registers -clock_pins] -group_path_count 1]
if {[llength $internal] > 0} {
  puts $channel "worst_slack_from_registers [format %.1f [get_property [lindex $internal 0] slack]]"
}
puts $channel "worst_slack_fast [format %.1f [worst_slack -max -corner fast]]"
foreach corner {slow fast} {
  puts $channel "worst_hold_slack_$corner [format %.1f [worst_slack -min -corner $corner]]"
  puts $channel "total_negative_hold_slack_$corner\
    [format %.1f [total_negative_slack -min -corner $corner]]"
}
close $channel
report_checks -path_delay max -corner slow -group_path_count 20 -endpoint_path_count 1 \
  -format end > $reports/worst_endpoints.rpt
check_setup -verbose > $reports/check_setup.rpt

# FAILING PATHS
# The worst path to every endpoint with negative slack, one line each, for
# setup at the slow corner and hold at either corner.
foreach {file delay corners} {failing.rpt max slow failing_hold.rpt min {slow fast}} {
  set channel [open $reports/$file w]
  foreach corner $corners {
    foreach path_end [find_timing_paths -path_delay $delay -corner $corner -slack_max 0 \
                        -group_path_count 1000000 -endpoint_path_count 1 \
                        -unique_paths_to_endpoint] {
      set points [get_property $path_end points]
      set start [get_full_name [get_property [lindex $points 0] pin]]
      set end [get_full_name [get_property $path_end endpoint]]
      puts $channel "[format %.1f [get_property $path_end slack]] $start $end"
    }
  }
  close $channel
}

# ENDPOINTS BY UNIT
# A path belongs to the unit that captures it. Lanes are one group over
# all their instances, and flops of the top level join the output ports in
# the top group.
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
  if {[llength $endpoints($group)] > 0} {
    foreach path_end [find_timing_paths -path_delay max -corner slow -to $endpoints($group) \
                        -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1 \
                        -unique_paths_to_endpoint] {
      incr violating
      set negative [expr {$negative + [get_property $path_end slack]}]
    }
  }
  puts $channel "violating_endpoints $violating"
  puts $channel "negative_slack [format %.1f $negative]"
  close $channel
  if {[llength $endpoints($group)] > 0} {
    report_checks -path_delay max -corner slow -to $endpoints($group) -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout} -digits 1 >> $reports/unit_$group.rpt
  }
}

# UNIT BOUNDARY
# For a unit synthesized alone, the worst path to every output port, by
# signal: where it starts and how much delay lies between the launching
# clock edge (or the input port) and the port. A path from an input port
# crosses the unit in one cycle.
if {$::env(TIMING_TOP) ne "kok_vpu"} {
  set input_delay [expr {0.30 * [get_property [get_clocks clk] period]}]
  set path_ends [find_timing_paths -path_delay max -corner slow -to [all_outputs] \
    -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint]
  foreach path_end $path_ends {
    set points [get_property $path_end points]
    set start_pin [get_property [lindex $points 0] pin]
    set arrival [get_property [lindex $points end] arrival]
    set port [get_full_name [get_property $path_end endpoint]]
    set signal [regsub {\[[0-9]+\]$} $port ""]
    if {[get_property $start_pin is_port]} {
      set kind port
      set delay [expr {$arrival - $input_delay}]
    } else {
      set kind register
      set delay $arrival
    }
    if {![info exists worst($signal)] || $delay > [lindex $worst($signal) 1]} {
      set worst($signal) [list $kind $delay [get_full_name $start_pin]]
    }
  }
  set channel [open $reports/boundary.rpt w]
  foreach signal [lsort [array names worst]] {
    lassign $worst($signal) kind delay start
    puts $channel "$signal $kind [format %.1f $delay] $start"
  }
  close $channel
}
