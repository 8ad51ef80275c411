rtl/common/kok_fifo.sv
rtl/common/kok_regfile_model.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/kok_ram_1r1w.sv
rtl/common/kok_ram_2r1w.sv
