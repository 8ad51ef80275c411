BUILD ?= large
SEED ?= 1

SEQ_DIR := build/$(BUILD)/unit-seq
SEQ_VFLAGS := --binary --timing --assert -j 2 $(TB_VERILATOR_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique +incdir+dv/unit/common
SEQ_RTL := rtl/pkg/$(BUILD)/kok_cfg_pkg.sv rtl/pkg/kok_pkg.sv -f rtl/common/sources.f \
	-f rtl/if/sources.f -f rtl/seq/sources.f rtl/check/kok_fifo_check.sv -f rtl/seq/checks.f
SEQ_TB := dv/unit/seq/seq_ref_pkg.sv dv/unit/seq/seq_stim_pkg.sv
SEQ_RENAME_RTL := rtl/rename/kok_rename.sv rtl/rob/kok_rob.sv rtl/rename/kok_rename_check.sv \
	rtl/rob/kok_rob_check.sv
SEQ_RUN := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: unit-seq
unit-seq:
	@mkdir -p $(SEQ_DIR)
	verilator $(SEQ_VFLAGS) -Mdir $(SEQ_DIR)/decoder --top-module tb_seq_decoder \
		$(SEQ_RTL) $(SEQ_TB) dv/unit/seq/tb_seq_decoder.sv
	verilator $(SEQ_VFLAGS) -Mdir $(SEQ_DIR)/sequencer --top-module tb_seq \
		$(SEQ_RTL) $(SEQ_TB) dv/unit/seq/tb_seq.sv
	verilator $(SEQ_VFLAGS) -Mdir $(SEQ_DIR)/rename --top-module tb_seq_rename \
		$(SEQ_RTL) $(SEQ_RENAME_RTL) dv/unit/seq/tb_seq_rename.sv
	@$(SEQ_DIR)/decoder/Vtb_seq_decoder $(SEQ_RUN) > $(SEQ_DIR)/decoder.log 2>&1; \
	 $(SEQ_DIR)/sequencer/Vtb_seq $(SEQ_RUN) > $(SEQ_DIR)/sequencer.log 2>&1; \
	 $(SEQ_DIR)/rename/Vtb_seq_rename $(SEQ_RUN) > $(SEQ_DIR)/rename.log 2>&1; \
	 logs="$(SEQ_DIR)/decoder.log $(SEQ_DIR)/sequencer.log $(SEQ_DIR)/rename.log"; \
	 cat $$logs | grep -E '^(PASS|FAIL|cycle|  )'; \
	 results=$$(grep -h '^RESULT' $$logs); \
	 runs=$$(printf '%s\n' "$$results" | grep -c '^RESULT'); \
	 passed=$$(printf '%s\n' "$$results" | sed -n 's/.*passed=\([0-9]*\).*/\1/p' | awk '{s+=$$1} END {print s+0}'); \
	 failed=$$(printf '%s\n' "$$results" | sed -n 's/.*failed=\([0-9]*\).*/\1/p' | awk '{s+=$$1} END {print s+0}'); \
	 if [ "$$runs" -ne 3 ]; then failed=$$((failed + 3 - runs)); echo "unit-seq: a testbench did not finish"; fi; \
	 echo "unit-seq: $$passed passed, $$failed failed"; \
	 [ "$$failed" -eq 0 ]
