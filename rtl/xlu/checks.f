rtl/xlu/kok_xlu_stream_check.sv
rtl/xlu/kok_xlu_perm_check.sv
rtl/xlu/kok_xlu_reduce_check.sv
rtl/xlu/kok_xlu_maskops_check.sv
rtl/xlu/kok_xlu_check.sv
rtl/xlu/kok_xlu_spread_check.sv
