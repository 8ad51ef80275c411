BUILD ?= large
SEED ?= 1
TESTS ?=

ifeq ($(filter $(BUILD),large small),)
$(error BUILD must be large or small, not '$(BUILD)')
endif

TOP := kok_vpu
BUILD_DIR := build/$(BUILD)
DESIGN_LIST := rtl/$(BUILD).f
CHECK_LIST := rtl/checks.f

.DEFAULT_GOAL := lint
.PHONY: lint lint-verilator lint-slang elab test soak mutants

# FRAGMENTS
# Unit testbenches, the kok_sim harness and the test programs bring their
# own rules. A missing harness or program fragment fails the test target
# rather than skipping the top-level tests.
UNIT_MAKEFILES := $(sort $(wildcard dv/unit/*/unit.mk))
UNITS := $(patsubst dv/unit/%/unit.mk,%,$(UNIT_MAKEFILES))
# Testbench models are compiled without optimisation, because their C++
# builds take far longer than their runs.
# The coverage target sets COVERAGE_VERILATOR_FLAGS in the environment, on
# a copy of the repository.
COVERAGE_VERILATOR_FLAGS ?=
TB_VERILATOR_FLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $(COVERAGE_VERILATOR_FLAGS)
# Verilator's C++ builds go through ccache where it is installed, so a
# mutant build recompiles only the modules it changes. Paths below the
# repository are hashed relative to it, so the mutant copies share entries.
export OBJCACHE ?= $(if $(shell command -v ccache),ccache)
export CCACHE_BASEDIR ?= $(CURDIR)
include $(UNIT_MAKEFILES)
-include dv/sim/sim.mk
-include dv/tests/tests.mk
# The reference model's self-test comes in with the program rules.
UNITS += $(if $(wildcard dv/model/model.mk),model)

# LINT
lint: lint-verilator lint-slang

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) --Mdir $(BUILD_DIR)/lint \
	  rtl/lint/verilator.vlt -f $(DESIGN_LIST) -f $(CHECK_LIST)

lint-slang:
	slang -q -f rtl/lint/slang.f --top $(TOP) -f $(DESIGN_LIST) -f $(CHECK_LIST)

# ELABORATION
# TMPDIR is kept short because Yosys helpers hang under a long one.
elab:
	mkdir -p $(BUILD_DIR)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD_DIR)/elab/yosys.log \
	  -p 'tcl syn/elab.tcl $(DESIGN_LIST) $(TOP) $(BUILD_DIR)/elab/$(TOP).il'

# TESTS
# A testbench named in SOAK_ONLY_UNITS_<build> runs in make soak on that
# build, and in make test only when TESTS names it.
test:
	+@BUILD='$(BUILD)' SEED='$(SEED)' TESTS='$(TESTS)' MAKE='$(MAKE)' \
	  UNITS='$(if $(TESTS),$(UNITS),$(filter-out $(SOAK_ONLY_UNITS_$(BUILD)),$(UNITS)))' \
	  scripts/run_tests.sh

# SOAK
# Before a release: the runs of dv/tests/soak.list, and the unit testbenches
# at their full lengths (SOAK set).
soak:
	+@BUILD='$(BUILD)' SEED='$(SEED)' TESTS='$(TESTS)' UNITS='$(UNITS)' MAKE='$(MAKE)' \
	  TEST_LIST=dv/tests/soak.list SOAK=1 scripts/run_tests.sh

# MUTANTS
mutants:
	+@MAKE='$(MAKE)' python3 dv/mutants/run.py --build $(BUILD) --seed $(SEED)

# COVERAGE
# Line, branch and cover-point coverage of every unit testbench and
# top-level test of one build, on a copy of the repository whose builds stay
# apart from the test builds. Its test verdict is that of make test, so CI
# runs it in place of make test on the small build.
.PHONY: coverage
coverage:
	+@BUILD='$(BUILD)' SEED='$(SEED)' MAKE='$(MAKE)' scripts/coverage.sh

# FORMAL
# SymbiYosys proofs at small sizes, each with deliberate test bugs that it
# must catch.
.PHONY: formal
formal:
	python3 dv/formal/run.py $(BUILD_DIR)/formal

# MODEL CHECKING
# Rumur models of the ordering rules, each with its deliberate test bugs.
# They run outside CI.
.PHONY: model
model:
	python3 dv/murphi/run.py $(BUILD_DIR)/model

# SYNTHESIS
# The OpenROAD flow synthesizes the build from syn/config.mk into
# build/$(BUILD)/syn/$(SYNTH_TOP), and OpenSTA times the netlist at the slow
# corner. SYNTH_TOP picks one unit (kok_lane) instead of the whole block,
# with the same config and SDC. Every run starts from a clean synthesis so
# that a changed config, SDC or script is never hidden by an older netlist.
.PHONY: synth
SYNTH_TOP ?= $(TOP)
SYNTHESIS_DIR := $(BUILD_DIR)/syn/$(SYNTH_TOP)
SYNTHESIS_RESULTS := $(SYNTHESIS_DIR)/results/asap7/$(SYNTH_TOP)/base
SYNTHESIS_REPORTS := $(SYNTHESIS_DIR)/reports/asap7/$(SYNTH_TOP)/base
SYNTHESIS_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYNTHESIS_DIR) \
  BUILD=$(BUILD) DESIGN_NAME=$(SYNTH_TOP) NUM_CORES=2

synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	TMPDIR=/tmp $(SYNTHESIS_FLOW) clean_synth
	TMPDIR=/tmp $(SYNTHESIS_FLOW) synth
	rm -rf $(SYNTHESIS_REPORTS)/timing
	TIMING_LIBS="$$($(SYNTHESIS_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	TIMING_NETLIST=$(SYNTHESIS_RESULTS)/1_2_yosys.v TIMING_TOP=$(SYNTH_TOP) \
	TIMING_SDC=syn/constraint.sdc TIMING_REPORTS=$(SYNTHESIS_REPORTS)/timing \
	  sta -no_splash -exit -threads 2 syn/timing.tcl > $(SYNTHESIS_DIR)/timing.log 2>&1 \
	  || { tail -20 $(SYNTHESIS_DIR)/timing.log; exit 1; }
	python3 scripts/timing_report.py --top $(SYNTH_TOP) --stat $(SYNTHESIS_REPORTS)/synth_stat.txt \
	  --timing $(SYNTHESIS_REPORTS)/timing > $(SYNTHESIS_DIR)/summary.txt; \
	  status=$$?; cat $(SYNTHESIS_DIR)/summary.txt; exit $$status
