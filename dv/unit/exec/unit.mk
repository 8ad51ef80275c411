EXEC_TB_DIR := build/$(BUILD)/unit-exec
EXEC_TB_SOURCES := rtl/pkg/$(BUILD)/kok_cfg_pkg.sv rtl/pkg/kok_pkg.sv \
  -f rtl/common/sources.f -f rtl/if/sources.f \
  -f rtl/issue/sources.f -f rtl/lane/sources.f -f rtl/xlu/sources.f \
  -f rtl/issue/checks.f -f rtl/lane/checks.f -f rtl/xlu/checks.f \
  dv/unit/exec/kok_exec_tb.sv
EXEC_TB_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/$(BUILD)/*.sv rtl/common/*.sv rtl/if/*.sv \
  rtl/issue/* rtl/lane/* rtl/xlu/* dv/unit/exec/*.sv)

.PHONY: unit-exec unit-exec-build

$(EXEC_TB_DIR)/Vkok_exec_tb: $(EXEC_TB_DEPS)
	@mkdir -p $(EXEC_TB_DIR)
	verilator --binary --timing --assert -j 2 $(TB_VERILATOR_FLAGS) --top-module kok_exec_tb \
	  --timescale 1ns/1ps --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
	  --Mdir $(EXEC_TB_DIR) -o Vkok_exec_tb $(EXEC_TB_SOURCES)

unit-exec-build: $(EXEC_TB_DIR)/Vkok_exec_tb

# CI runs a third of the random instructions, make soak all of them. The
# large build runs this testbench in make soak only, because its model build
# is the longest job of that build's make test, and the top-level programs
# run every lane of the large build against Spike.
EXEC_TB_INSTRUCTIONS := $(if $(SOAK),12000,4000)
SOAK_ONLY_UNITS_large += exec

unit-exec: unit-exec-build
	$(EXEC_TB_DIR)/Vkok_exec_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  +instructions=$(EXEC_TB_INSTRUCTIONS) $(if $(UNIT_STOP_AT_FAILURE),+stop_at_failure)
