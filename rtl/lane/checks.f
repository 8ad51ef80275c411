rtl/lane/kok_lane_check.sv
