rtl/top/kok_counters.sv
rtl/top/kok_vpu.sv
