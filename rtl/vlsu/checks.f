rtl/vlsu/kok_vlsu_check.sv
rtl/vlsu/kok_vlsu_egen_check.sv
rtl/vlsu/kok_vlsu_ldq_check.sv
