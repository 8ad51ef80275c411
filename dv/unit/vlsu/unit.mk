# Load-store unit testbench.

BUILD ?= large
SEED ?= 1
UNIT_VLSU_DIR ?= build/$(BUILD)/unit-vlsu
UNIT_VLSU_JOBS ?= 2

UNIT_VLSU_SOURCES = \
	rtl/pkg/$(BUILD)/kok_cfg_pkg.sv \
	rtl/pkg/kok_pkg.sv \
	-f rtl/common/sources.f \
	-f rtl/if/sources.f \
	-f rtl/vlsu/sources.f \
	-f rtl/vlsu/checks.f \
	dv/unit/vlsu/kok_vlsu_tb.sv
UNIT_VLSU_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/$(BUILD)/*.sv rtl/common/* rtl/if/* rtl/vlsu/* \
	dv/unit/vlsu/*)

.PHONY: unit-vlsu unit-vlsu-build
$(UNIT_VLSU_DIR)/kok_vlsu_tb: $(UNIT_VLSU_DEPS)
	mkdir -p $(UNIT_VLSU_DIR)
	verilator --binary --timing --assert --x-initial unique --x-assign unique $(TB_VERILATOR_FLAGS) \
		-j $(UNIT_VLSU_JOBS) --unroll-count 4 -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND -Wno-fatal \
		--top-module kok_vlsu_tb --Mdir $(UNIT_VLSU_DIR) -o kok_vlsu_tb \
		$(UNIT_VLSU_SOURCES)

unit-vlsu-build: $(UNIT_VLSU_DIR)/kok_vlsu_tb

# CI runs half of each random program, make soak all of it.
UNIT_VLSU_RANDOM_PERCENT := $(if $(SOAK),100,50)

unit-vlsu: unit-vlsu-build
	$(UNIT_VLSU_DIR)/kok_vlsu_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  +random_percent=$(UNIT_VLSU_RANDOM_PERCENT) $(if $(UNIT_STOP_AT_FAILURE),+stop_at_failure)
