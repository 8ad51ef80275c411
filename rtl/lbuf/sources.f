rtl/lbuf/kok_lbuf_age.sv
rtl/lbuf/kok_lbuf_lru.sv
rtl/lbuf/kok_lbuf_wait.sv
rtl/lbuf/kok_lbuf_lines.sv
rtl/lbuf/kok_lbuf_data.sv
rtl/lbuf/kok_lbuf_detect.sv
rtl/lbuf/kok_lbuf_mshr.sv
rtl/lbuf/kok_lbuf_write.sv
rtl/lbuf/kok_lbuf.sv
