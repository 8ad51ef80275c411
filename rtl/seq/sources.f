rtl/seq/kok_seq_pkg.sv
rtl/seq/kok_decode_table.sv
rtl/seq/kok_decoder.sv
rtl/seq/kok_splitter.sv
rtl/seq/kok_sequencer.sv
