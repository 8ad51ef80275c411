rtl/xlu/kok_xlu_check.sv
rtl/xlu/kok_xlu_spread_check.sv
