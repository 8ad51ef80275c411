BUILD ?= large
SEED ?= 1
UNIT_LBUF_DIR ?= build/$(BUILD)/unit-lbuf
UNIT_LBUF_JOBS ?= 2

UNIT_LBUF_SOURCES = \
	rtl/pkg/$(BUILD)/kok_cfg_pkg.sv \
	rtl/pkg/kok_pkg.sv \
	-f rtl/common/sources.f \
	-f rtl/if/sources.f \
	-f rtl/lbuf/sources.f \
	rtl/check/kok_fifo_check.sv \
	-f rtl/lbuf/checks.f \
	dv/unit/lbuf/kok_lbuf_axi_mem.sv \
	dv/unit/lbuf/kok_lbuf_tb.sv
UNIT_LBUF_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/$(BUILD)/*.sv rtl/common/* rtl/if/* rtl/lbuf/* \
	rtl/check/kok_fifo_check.sv dv/unit/lbuf/*)

# The width warnings are off because the testbench mixes int and vector
# arithmetic freely. The design files get -Wall from make lint.
.PHONY: unit-lbuf unit-lbuf-build
$(UNIT_LBUF_DIR)/kok_lbuf_tb: $(UNIT_LBUF_DEPS)
	mkdir -p $(UNIT_LBUF_DIR)
	verilator --binary --timing --assert --x-initial unique --x-assign unique $(TB_VERILATOR_FLAGS) \
		-j $(UNIT_LBUF_JOBS) -Wno-WIDTHTRUNC -Wno-WIDTHEXPAND \
		--top-module kok_lbuf_tb --Mdir $(UNIT_LBUF_DIR) -o kok_lbuf_tb \
		$(UNIT_LBUF_SOURCES)

unit-lbuf-build: $(UNIT_LBUF_DIR)/kok_lbuf_tb

unit-lbuf: unit-lbuf-build
	$(UNIT_LBUF_DIR)/kok_lbuf_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	  $(if $(UNIT_STOP_AT_FAILURE),+stop_at_failure)
