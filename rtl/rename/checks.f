rtl/rename/kok_rename_check.sv
