rtl/xlu/kok_xlu_perm.sv
rtl/xlu/kok_xlu_reduce.sv
rtl/xlu/kok_xlu_maskops.sv
rtl/xlu/kok_xlu.sv
rtl/xlu/kok_xlu_spread.sv
