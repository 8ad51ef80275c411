rtl/xlu/kok_xlu_check.sv
