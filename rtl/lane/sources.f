rtl/lane/kok_lane_adder.sv
rtl/lane/kok_lane_shifter.sv
rtl/lane/kok_lane_alu.sv
rtl/lane/kok_lane_fxp.sv
rtl/lane/kok_lane_mac.sv
rtl/lane/kok_lane_div.sv
rtl/lane/kok_lane_saturation.sv
rtl/lane/kok_lane_pipe.sv
rtl/lane/kok_lane_mac_pipe.sv
rtl/lane/kok_lane_div_pipe.sv
rtl/lane/kok_lane.sv
