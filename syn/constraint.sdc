# CLOCK
# 450 MHz, in the picoseconds of the ASAP7 libraries
set clk_period 2222
create_clock -name clk -period $clk_period [get_ports clk]

# PORT DELAYS
# Every port faces a flop of the scalar core, the MMU model or the AXI
# fabric on the same clock. The neighbour gets 30% of the period on each
# side of the boundary. The minimum input delay is the fastest
# clock-to-output of a rising-edge flop in the platform libraries
# (DFFHQNx1 at the fast corner, 32.2 ps), and the minimum output delay is
# minus the largest hold time of one (DFFASRHQNx1 at the slow corner,
# 73.8 ps). One value serves both corners, so each is taken at the corner
# where it leaves the least hold slack.
set input_max [expr {0.30 * $clk_period}]
set input_min 32.2
set output_max [expr {0.30 * $clk_period}]
set output_min -73.8
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.9 [all_outputs]

# RESET
# The synchronous reset goes from its port to every unit on one net, which
# stays unbuffered until placement, so its delay before placement is
# meaningless. A pre-layout run sets pre_layout before reading this file,
# and the reset is then cut from timing so that only data paths are reported.
if {[info exists ::pre_layout] && $::pre_layout} {
  set_false_path -from [get_ports rst]
}
