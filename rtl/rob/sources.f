rtl/rob/kok_rob.sv
