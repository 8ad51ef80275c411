[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL kok_cfg_pkg.sv kok_pkg.sv kok_fifo.sv kok_regfile_model.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv kok_ram_1r1w.sv kok_lbuf_mshr.sv kok_lbuf_mshr_formal.sv --top kok_lbuf_mshr_formal
prep -top kok_lbuf_mshr_formal

[files]
dv/formal/kok_cfg_pkg.sv
rtl/pkg/kok_pkg.sv
rtl/common/kok_fifo.sv
rtl/common/kok_regfile_model.sv
rtl/common/fakeregfile_32x46.sv
rtl/common/fakeregfile_64x64.sv
rtl/common/fakeregfile_128x64.sv
rtl/common/kok_ram_1r1w.sv
rtl/lbuf/kok_lbuf_mshr.sv
dv/formal/mshr/kok_lbuf_mshr_formal.sv
