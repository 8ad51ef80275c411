[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: aigsmt none
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL kok_cfg_pkg.sv kok_pkg.sv kok_lbuf_age.sv kok_lbuf_lru.sv kok_lbuf_wait.sv kok_lbuf_wait_formal.sv --top kok_lbuf_wait_formal
prep -top kok_lbuf_wait_formal

[files]
dv/formal/kok_cfg_pkg.sv
rtl/pkg/kok_pkg.sv
rtl/lbuf/kok_lbuf_age.sv
rtl/lbuf/kok_lbuf_lru.sv
rtl/lbuf/kok_lbuf_wait.sv
dv/formal/wait/kok_lbuf_wait_formal.sv
