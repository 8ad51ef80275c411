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
# CI runs half of the random decodes and random sequencer cycles, make soak
# all of them.
SEQ_RANDOM_PERCENT := $(if $(SOAK),100,50)
# The sequencer differs between the builds only in its sizes, which the
# large build's top-level programs exercise, so that build runs this
# testbench in make soak only.
SOAK_ONLY_UNITS_large += seq
SEQ_RUN := +verilator+rand+reset+2 +verilator+seed+$(SEED) +random_percent=$(SEQ_RANDOM_PERCENT)

# BENCHES
# Three testbenches, each with its own model
SEQ_BENCHES := decoder sequencer rename
SEQ_TOP_decoder := tb_seq_decoder
SEQ_TOP_sequencer := tb_seq
SEQ_TOP_rename := tb_seq_rename
SEQ_SOURCES_decoder := $(SEQ_RTL) $(SEQ_TB) dv/unit/seq/tb_seq_decoder.sv
SEQ_SOURCES_sequencer := $(SEQ_RTL) $(SEQ_TB) dv/unit/seq/tb_seq.sv
SEQ_SOURCES_rename := $(SEQ_RTL) $(SEQ_RENAME_RTL) dv/unit/seq/tb_seq_rename.sv

SEQ_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/$(BUILD)/*.sv rtl/common/* rtl/if/* rtl/seq/* \
	rtl/check/kok_fifo_check.sv dv/unit/seq/* dv/unit/common/*)
SEQ_DEPS_decoder := $(SEQ_DEPS)
SEQ_DEPS_sequencer := $(SEQ_DEPS)
SEQ_DEPS_rename := $(SEQ_DEPS) $(SEQ_RENAME_RTL)

.PHONY: unit-seq unit-seq-build $(addprefix unit-seq-,$(SEQ_BENCHES))

# Each bench target runs its model and fails on a failed check or a missing
# result line.
define seq_bench
$(SEQ_DIR)/$(1)/V$(SEQ_TOP_$(1)): $(SEQ_DEPS_$(1))
	@mkdir -p $(SEQ_DIR)
	verilator $(SEQ_VFLAGS) -Mdir $(SEQ_DIR)/$(1) --top-module $(SEQ_TOP_$(1)) $(SEQ_SOURCES_$(1)) \
		> $(SEQ_DIR)/$(1)-build.log 2>&1 || { tail -n 40 $(SEQ_DIR)/$(1)-build.log; exit 1; }

unit-seq-$(1): $(SEQ_DIR)/$(1)/V$(SEQ_TOP_$(1))
	@$(SEQ_DIR)/$(1)/V$(SEQ_TOP_$(1)) $(SEQ_RUN) > $(SEQ_DIR)/$(1).log 2>&1; \
	 grep -E '^(PASS|FAIL|cycle|  )' $(SEQ_DIR)/$(1).log; \
	 grep -q -E '^RESULT .* failed=0( |$$$$)' $(SEQ_DIR)/$(1).log
endef
$(foreach bench,$(SEQ_BENCHES),$(eval $(call seq_bench,$(bench))))

# A mutant run stops at the first bench that fails, so it builds the first
# bench here and each later one only when it reaches it.
SEQ_BUILD_BENCHES := $(if $(UNIT_STOP_AT_FAILURE),$(firstword $(SEQ_BENCHES)),$(SEQ_BENCHES))

unit-seq-build: $(foreach bench,$(SEQ_BUILD_BENCHES),$(SEQ_DIR)/$(bench)/V$(SEQ_TOP_$(bench)))

# The benches run side by side and every one of them runs, unless
# UNIT_STOP_AT_FAILURE is set (as the mutant runner does), which runs them in
# order and stops at the first failure.
unit-seq:
	@rm -f $(addprefix $(SEQ_DIR)/,$(addsuffix .log,$(SEQ_BENCHES)))
	@$(MAKE) --no-print-directory $(if $(UNIT_STOP_AT_FAILURE),,-k -j3 --output-sync=target) \
	  $(addprefix unit-seq-,$(SEQ_BENCHES)) BUILD=$(BUILD) SEED=$(SEED); \
	 status=$$?; \
	 logs="$(addprefix $(SEQ_DIR)/,$(addsuffix .log,$(SEQ_BENCHES)))"; \
	 results=$$(cat $$logs 2>/dev/null | grep '^RESULT'); \
	 runs=$$(printf '%s\n' "$$results" | grep -c '^RESULT'); \
	 passed=$$(printf '%s\n' "$$results" | sed -n 's/.*passed=\([0-9]*\).*/\1/p' | awk '{s+=$$1} END {print s+0}'); \
	 failed=$$(printf '%s\n' "$$results" | sed -n 's/.*failed=\([0-9]*\).*/\1/p' | awk '{s+=$$1} END {print s+0}'); \
	 if [ "$$runs" -ne 3 ]; then failed=$$((failed + 3 - runs)); echo "unit-seq: a testbench did not finish"; fi; \
	 if [ "$$status" -ne 0 ] && [ "$$failed" -eq 0 ]; then failed=1; fi; \
	 echo "unit-seq: $$passed passed, $$failed failed"; \
	 [ "$$failed" -eq 0 ]
