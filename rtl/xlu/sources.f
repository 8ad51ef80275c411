rtl/xlu/kok_xlu.sv
rtl/xlu/kok_xlu_spread.sv
