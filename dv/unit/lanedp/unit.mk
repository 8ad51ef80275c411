LANEDP_TB_DIR := build/$(BUILD)/unit-lanedp
LANEDP_TB_SOURCES := rtl/pkg/$(BUILD)/kok_cfg_pkg.sv rtl/pkg/kok_pkg.sv \
  rtl/lane/kok_lane_adder.sv rtl/lane/kok_lane_shifter.sv rtl/lane/kok_lane_alu.sv \
  rtl/lane/kok_lane_fxp.sv rtl/lane/kok_lane_mac.sv rtl/lane/kok_lane_div.sv \
  rtl/lane/kok_lane_div_check.sv rtl/lane/kok_lane_mac_check.sv \
  rtl/if/kok_exec_pkg.sv rtl/if/kok_lane_if.sv rtl/xlu/kok_xlu_spread.sv \
  dv/unit/lanedp/lane_ref_pkg.sv dv/unit/lanedp/kok_lanedp_tb.sv
LANEDP_TB_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/$(BUILD)/*.sv rtl/lane/kok_lane_*.sv \
  rtl/if/kok_exec_pkg.sv rtl/if/kok_lane_if.sv rtl/xlu/kok_xlu_spread.sv dv/unit/lanedp/*.sv)

# The datapaths and their reference use no build parameter, so make test
# runs this testbench on the small build only, and the large build runs it in
# make soak.
SOAK_ONLY_UNITS_large += lanedp

.PHONY: unit-lanedp unit-lanedp-build

$(LANEDP_TB_DIR)/Vkok_lanedp_tb: $(LANEDP_TB_DEPS)
	@mkdir -p $(LANEDP_TB_DIR)
	verilator --binary --timing --assert -j 2 $(TB_VERILATOR_FLAGS) --top-module kok_lanedp_tb \
	  --timescale 1ns/1ps --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
	  --Mdir $(LANEDP_TB_DIR) -o Vkok_lanedp_tb $(LANEDP_TB_SOURCES)

unit-lanedp-build: $(LANEDP_TB_DIR)/Vkok_lanedp_tb

unit-lanedp: unit-lanedp-build
	$(LANEDP_TB_DIR)/Vkok_lanedp_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
