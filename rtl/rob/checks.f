rtl/rob/kok_rob_check.sv
