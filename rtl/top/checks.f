rtl/top/kok_vpu_check.sv
