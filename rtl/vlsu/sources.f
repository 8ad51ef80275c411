rtl/vlsu/kok_vlsu_pkg.sv
rtl/vlsu/kok_vlsu_utlb.sv
rtl/vlsu/kok_vlsu_egen.sv
rtl/vlsu/kok_vlsu_agen.sv
rtl/vlsu/kok_vlsu_ldreq.sv
rtl/vlsu/kok_vlsu_ldq.sv
rtl/vlsu/kok_vlsu_stq.sv
rtl/vlsu/kok_vlsu.sv
