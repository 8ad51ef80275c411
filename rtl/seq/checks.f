rtl/seq/kok_sequencer_check.sv
