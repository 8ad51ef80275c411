XLU_TB_DIR := build/$(BUILD)/unit-xlu
XLU_PACKAGES := rtl/pkg/$(BUILD)/kok_cfg_pkg.sv rtl/pkg/kok_pkg.sv
# The engines are linted on their own before the testbench is built.
XLU_ENGINES := rtl/xlu/kok_xlu_perm.sv rtl/xlu/kok_xlu_reduce.sv rtl/xlu/kok_xlu_maskops.sv
XLU_CHECKS := rtl/xlu/kok_xlu_stream_check.sv rtl/xlu/kok_xlu_perm_check.sv \
  rtl/xlu/kok_xlu_reduce_check.sv rtl/xlu/kok_xlu_maskops_check.sv
XLU_TB_SOURCES := $(XLU_PACKAGES) -f rtl/common/sources.f $(XLU_ENGINES) $(XLU_CHECKS) \
  dv/unit/xlu/kok_xlu_tb.sv
XLU_TB_DEPS := $(wildcard rtl/pkg/*.sv rtl/pkg/$(BUILD)/*.sv rtl/common/*.sv) $(XLU_ENGINES) \
  $(XLU_CHECKS) dv/unit/xlu/kok_xlu_tb.sv

.PHONY: unit-xlu unit-xlu-build lint-xlu

lint-xlu:
	@for top in kok_xlu_perm kok_xlu_reduce kok_xlu_maskops; do \
	  verilator --lint-only -Wall --top-module $$top --Mdir $(XLU_TB_DIR)/lint \
	    rtl/lint/verilator.vlt $(XLU_PACKAGES) $(XLU_ENGINES) $(XLU_CHECKS) || exit 1; \
	  slang -q -f rtl/lint/slang.f --top $$top $(XLU_PACKAGES) $(XLU_ENGINES) $(XLU_CHECKS) || exit 1; \
	done

$(XLU_TB_DIR)/Vkok_xlu_tb: $(XLU_TB_DEPS)
	@mkdir -p $(XLU_TB_DIR)
	verilator --binary --timing --assert -j 2 $(TB_VERILATOR_FLAGS) --top-module kok_xlu_tb \
	  --timescale 1ns/1ps --x-initial unique --x-assign unique -Wno-fatal -Wno-lint -Wno-style \
	  --Mdir $(XLU_TB_DIR) -o Vkok_xlu_tb $(XLU_TB_SOURCES)

unit-xlu-build: lint-xlu $(XLU_TB_DIR)/Vkok_xlu_tb

unit-xlu: unit-xlu-build
	$(XLU_TB_DIR)/Vkok_xlu_tb +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
