rtl/vlsu/kok_vlsu_check.sv
