rtl/rename/kok_rename.sv
