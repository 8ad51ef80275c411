rtl/common/kok_ram_check.sv
