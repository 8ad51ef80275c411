RENAME_ROB_DIR   := build/$(BUILD)/unit-rename_rob
RENAME_ROB_TESTS := directed free_empty faults random reset restore_starved segment_fof \
	full_queue squash_credit
RENAME_ROB_SRCS  := rtl/pkg/$(BUILD)/kok_cfg_pkg.sv rtl/pkg/kok_pkg.sv \
	rtl/common/kok_fifo.sv rtl/common/kok_ram_1r1w.sv \
	rtl/check/kok_fifo_check.sv \
	$(shell cat rtl/if/sources.f rtl/rename/sources.f rtl/rob/sources.f \
		rtl/rename/checks.f rtl/rob/checks.f) \
	dv/unit/rename_rob/kok_rename_rob_tb.sv

# Rename and the reorder buffer differ between the builds only in their
# sizes, so the large build runs this testbench in make soak only.
SOAK_ONLY_UNITS_large += rename_rob

.PHONY: unit-rename_rob unit-rename_rob-build
unit-rename_rob-build: $(RENAME_ROB_DIR)/Vkok_rename_rob_tb

unit-rename_rob: unit-rename_rob-build
	@pass=0; fail=0; \
	for test in $(RENAME_ROB_TESTS); do \
		if $(RENAME_ROB_DIR)/Vkok_rename_rob_tb +test=$$test +seed=$(SEED) \
			+verilator+rand+reset+2 +verilator+seed+$(SEED) \
			> $(RENAME_ROB_DIR)/$$test.log 2>&1 \
			&& grep -q "^PASS $$test" $(RENAME_ROB_DIR)/$$test.log; then \
			pass=$$((pass + 1)); grep "^PASS" $(RENAME_ROB_DIR)/$$test.log; \
		else \
			fail=$$((fail + 1)); echo "FAIL $$test seed $(SEED), log $(RENAME_ROB_DIR)/$$test.log"; \
			grep -m 10 "ERROR\|%Error" $(RENAME_ROB_DIR)/$$test.log; \
			$(if $(UNIT_STOP_AT_FAILURE),break;) \
		fi; \
	done; \
	echo "unit-rename_rob: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(RENAME_ROB_DIR)/Vkok_rename_rob_tb: $(RENAME_ROB_SRCS) dv/unit/common/kok_rename_rob_units.svh \
		dv/unit/rename_rob/unit.mk
	@mkdir -p $(RENAME_ROB_DIR)
	verilator --binary --timing --assert $(TB_VERILATOR_FLAGS) -Wno-fatal -Wno-lint -Wno-style \
		--x-initial unique --x-assign unique -j 2 +incdir+dv/unit/common \
		--top-module kok_rename_rob_tb -Mdir $(RENAME_ROB_DIR)/obj \
		-o ../Vkok_rename_rob_tb $(RENAME_ROB_SRCS) > $(RENAME_ROB_DIR)/build.log 2>&1 \
		|| (tail -n 40 $(RENAME_ROB_DIR)/build.log; exit 1)
