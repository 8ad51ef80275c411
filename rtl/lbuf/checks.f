rtl/lbuf/kok_lbuf_check.sv
rtl/lbuf/kok_lbuf_lines_check.sv
rtl/lbuf/kok_lbuf_mshr_check.sv
rtl/lbuf/kok_lbuf_wait_check.sv
rtl/lbuf/kok_lbuf_data_check.sv
