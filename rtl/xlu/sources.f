rtl/xlu/kok_xlu.sv
