rtl/lane/kok_lane_check.sv
rtl/lane/kok_lane_div_check.sv
