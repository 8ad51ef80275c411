rtl/common/kok_fifo.sv
rtl/common/kok_ram_1r1w.sv
rtl/common/kok_ram_2r1w.sv
