rtl/lane/kok_lane_alu.sv
rtl/lane/kok_lane_pipe.sv
rtl/lane/kok_lane.sv
