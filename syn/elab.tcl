# Usage: yosys -p "tcl syn/elab.tcl <file list> <top> <netlist out>"
lassign $argv file_list top netlist_file

# READ AND ELABORATE
# Concurrent assertions are skipped because read_slang cannot lower most of
# them. Verilator checks them in lint and in every test. The unroll limit is
# raised from 4000 because nested loops over every line and pick of the
# large build's line buffer exceed it.
yosys read_slang --ignore-assertions --unroll-limit 1000000 -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean

# LOOPS, DRIVERS AND LATCHES
yosys check -assert -nolatches -noinit
yosys select -assert-none t:\$sr t:\$_SR_*

# X-DRIVEN NETS
# read_slang drives a variable that nothing assigns with the constant x
# rather than leaving it undriven, and check accepts that. After opt_clean
# such a net is a module-level connection to an x constant, so those are
# listed here. Don't-care values inside muxes stay on cell ports.
yosys write_rtlil $netlist_file
set channel [open $netlist_file r]
set netlist [read $channel]
close $channel
set undriven {}
foreach line [split $netlist "\n"] {
  if {[regexp {^  connect (\S+(?: \[[0-9:]+\])?) (.*)$} $line -> lhs rhs]
      && [regexp {[0-9]+'[01xz]*x} $rhs]} {
    lappend undriven $lhs
  }
}
if {[llength $undriven] > 0} {
  foreach net $undriven {
    puts stderr "elab: $net is not driven"
  }
  error "[llength $undriven] undriven nets in $top"
}

yosys stat
