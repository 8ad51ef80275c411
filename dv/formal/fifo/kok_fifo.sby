[tasks]
prove
bmc
cover

[options]
prove: mode prove
# The installed yosys-witness cannot convert a PDR counterexample, and the
# conversion error would hide the failure. The bmc task gives the trace.
prove: aigsmt none
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL kok_fifo.sv kok_fifo_formal.sv --top kok_fifo_formal
prep -top kok_fifo_formal

[files]
rtl/common/kok_fifo.sv
dv/formal/fifo/kok_fifo_formal.sv
