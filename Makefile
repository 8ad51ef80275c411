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
# Verilator would pack a model's C++ into one compile unit per build job.
# Eight units cost about a second of compile time each, and a mutant build
# then recompiles an eighth of the evaluation code rather than half of it.
# The coverage target sets COVERAGE_VERILATOR_FLAGS in the environment, on
# a copy of the repository.
COVERAGE_VERILATOR_FLAGS ?=
TB_VERILATOR_FLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --output-groups 8 \
  $(COVERAGE_VERILATOR_FLAGS)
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
# build, and in make test only when TESTS names it or ALL_UNITS is set (make
# coverage sets it).
ALL_UNITS ?=
test:
	+@BUILD='$(BUILD)' SEED='$(SEED)' TESTS='$(TESTS)' MAKE='$(MAKE)' \
	  UNITS='$(if $(TESTS)$(ALL_UNITS),$(UNITS),$(filter-out $(SOAK_ONLY_UNITS_$(BUILD)),$(UNITS)))' \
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
# One flat run of the block does not fit in the memory of a shared machine,
# so the block is synthesized by hierarchy. The OpenROAD flow synthesizes
# every unit once into build/$(BUILD)/syn/<unit>, then the top level with the
# units as black boxes into build/$(BUILD)/syn/kok_vpu, all from
# syn/config.mk. OpenSTA links the netlists into the whole block and times
# it at the slow corner with the same SDC. SYNTH_TOP=<unit> synthesizes and
# times one unit alone. A netlist is made again from a clean start whenever
# its own RTL folder, the shared RTL, the config, the SDC or the hierarchy
# script is newer. The top level depends on every RTL file.
.PHONY: synth
SYNTH_TOP ?= $(TOP)
SYNTH_UNITS := kok_sequencer kok_rename kok_rob kok_issue kok_lane kok_xlu kok_vlsu kok_lbuf
SYNTH_DIR := $(BUILD_DIR)/syn
SYNTH_PARTS := $(if $(filter $(TOP),$(SYNTH_TOP)),$(SYNTH_UNITS) $(TOP),$(SYNTH_TOP))
SYNTH_INPUTS := $(shell find rtl/common rtl/if rtl/pkg -name '*.sv') $(wildcard rtl/*.f) \
  syn/config.mk syn/keep_units.tcl syn/constraint.sdc
SYNTH_FOLDER_kok_sequencer := seq
SYNTH_FOLDER_kok_rename := rename
SYNTH_FOLDER_kok_rob := rob
SYNTH_FOLDER_kok_issue := issue
SYNTH_FOLDER_kok_lane := lane
SYNTH_FOLDER_kok_xlu := xlu
SYNTH_FOLDER_kok_vlsu := vlsu
SYNTH_FOLDER_kok_lbuf := lbuf
$(foreach unit,$(SYNTH_UNITS),$(eval $(SYNTH_DIR)/$(unit)/synth.done: \
  $(shell find rtl/$(SYNTH_FOLDER_$(unit)) -name '*.sv' -o -name '*.f')))
$(SYNTH_DIR)/$(TOP)/synth.done: $(shell find rtl -name '*.sv' -o -name '*.f')
# Each synthesis may map at most this many gigabytes, so a runaway run fails
# instead of starving the machine.
SYNTH_MEMORY_GB ?= 12
synth_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(SYNTH_DIR)/$(1) \
  BUILD=$(BUILD) DESIGN_NAME=$(1) NUM_CORES=2
synth_results = $(SYNTH_DIR)/$(1)/results/asap7/$(1)/base
synth_reports = $(SYNTH_DIR)/$(1)/reports/asap7/$(1)/base
SYNTH_TIMING := $(SYNTH_DIR)/timing/$(SYNTH_TOP)

$(SYNTH_DIR)/%/synth.done: $(SYNTH_INPUTS)
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	rm -f $@
	TMPDIR=/tmp $(call synth_flow,$*) clean_synth
	TMPDIR=/tmp prlimit --as=$$(($(SYNTH_MEMORY_GB) << 30)) \
	  $(call synth_flow,$*) $(CURDIR)/$(call synth_results,$*)/1_2_yosys.v
	touch $@

# Parts are synthesized one after another to bound the memory in use. A
# part that fails leaves the others to run, and the report then fails on
# its missing netlist.
synth:
	@status=0; for part in $(SYNTH_PARTS); do \
	  $(MAKE) --no-print-directory $(SYNTH_DIR)/$$part/synth.done || status=1; \
	done; \
	rm -rf $(SYNTH_TIMING); mkdir -p $(SYNTH_TIMING); \
	TIMING_LIBS="$$($(call synth_flow,$(SYNTH_TOP)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	TIMING_LIBS_FAST="$$($(call synth_flow,$(SYNTH_TOP)) print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')" \
	TIMING_NETLISTS="$(foreach part,$(SYNTH_PARTS),$(call synth_results,$(part))/1_2_yosys.v)" \
	TIMING_TOP=$(SYNTH_TOP) TIMING_SDC=syn/constraint.sdc TIMING_REPORTS=$(SYNTH_TIMING) \
	  sta -no_splash -exit -threads 2 syn/timing.tcl > $(SYNTH_TIMING)/timing.log 2>&1 \
	  || { tail -20 $(SYNTH_TIMING)/timing.log; exit 1; }; \
	python3 scripts/timing_report.py --top $(SYNTH_TOP) --timing $(SYNTH_TIMING) \
	  $(foreach part,$(SYNTH_PARTS),--stat $(call synth_reports,$(part))/synth_stat.txt) \
	  > $(SYNTH_TIMING)/summary.txt || status=1; \
	cat $(SYNTH_TIMING)/summary.txt; exit $$status

# GATE LEVEL
# The netlists of make synth, linked with the ASAP7 cell models of the
# OpenROAD flow and the macro models of rtl/common. gate-reset starts every
# flop unknown in Icarus, and then does the same on a copy of the netlist
# with a reset tied off, a deliberate test bug that it must catch. With
# GATE_UNIT=<unit> it checks that unit's netlist alone, with a testbench
# written from its port list. gate-test runs one top-level program on the
# netlists in kok_sim. The harness has no register backdoor at gate level,
# so registers are compared only through the program's stores and scalar
# responses. GATE_SYN_DIR may point at netlists synthesized in another tree.
.PHONY: gate gate-reset gate-test
GATE_DIR := $(BUILD_DIR)/gate
GATE_SYN_DIR ?= $(SYNTH_DIR)
GATE_UNIT ?=
# Inputs of GATE_UNIT set to all ones when reset ends, such as the
# ctrl.init_done that the block raises after register zeroing
GATE_UNIT_HIGH ?=
gate_netlist = $(GATE_SYN_DIR)/$(1)/results/asap7/$(1)/base/1_2_yosys.v
GATE_NETLISTS = $(foreach part,$(or $(GATE_UNIT),$(SYNTH_UNITS) $(TOP)),$(call gate_netlist,$(part)))
GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(addprefix $(GATE_CELL_DIR)/asap7sc7p5t_,AO_RVT_TT_201020.v OA_RVT_TT_201020.v \
  SIMPLE_RVT_TT_201020.v INVBUF_RVT_TT_201020.v SEQ_RVT_TT_220101.v)
GATE_MACROS := rtl/common/kok_regfile_model.sv $(sort $(wildcard rtl/common/fakeregfile_*.sv))
GATE_PACKAGES := rtl/pkg/$(BUILD)/kok_cfg_pkg.sv rtl/pkg/kok_pkg.sv
# The interface sets no minimum length for the synchronous reset, so one
# clock edge must be enough.
GATE_RESET_CYCLES ?= 1
GATE_BUG_UNIT ?= u_rob
GATE_PROGRAM ?= arith_ops
GATE_RESET_DIR = $(GATE_DIR)/reset$(if $(GATE_UNIT),_$(GATE_UNIT))
GATE_RESET_TB = $(if $(GATE_UNIT),$(GATE_RESET_DIR)/tb.sv,$(GATE_PACKAGES) dv/gate/kok_gate_reset_tb.sv)
GATE_RESET_TOP = $(if $(GATE_UNIT),kok_gate_unit_reset_tb,kok_gate_reset_tb)
GATE_BUG_NAME = $(if $(GATE_UNIT),the reset of $(GATE_UNIT),the reset of $(GATE_BUG_UNIT))

gate: gate-reset gate-test

gate_inputs_present = @for file in $(1); do \
  test -f "$$file" || { echo "gate: $$file is missing, run make synth BUILD=$(BUILD)"; exit 1; }; done

# Builds $(1).vvp from the testbench and the netlists given in $(2)
gate_reset_build = iverilog -g2012 -o $(GATE_RESET_DIR)/$(1).vvp -s $(GATE_RESET_TOP) $(GATE_RESET_TB) \
  $(GATE_MACROS) $(2) $(GATE_CELLS) > $(GATE_RESET_DIR)/$(1)_build.log 2>&1 \
  || { tail -20 $(GATE_RESET_DIR)/$(1)_build.log; exit 1; }
gate_reset_run = vvp -n $(GATE_RESET_DIR)/$(1).vvp +reset_cycles=$(GATE_RESET_CYCLES) \
  > $(GATE_RESET_DIR)/$(1).log 2>&1; grep kok_gate_reset: $(GATE_RESET_DIR)/$(1).log

gate-reset:
	$(call gate_inputs_present,$(GATE_NETLISTS) $(GATE_CELLS))
	rm -rf $(GATE_RESET_DIR)
	mkdir -p $(GATE_RESET_DIR)
	$(if $(GATE_UNIT),python3 dv/gate/unit_reset_tb.py --unit $(GATE_UNIT) \
	  $(addprefix --high ,$(GATE_UNIT_HIGH)) $(GATE_NETLISTS) $(GATE_RESET_DIR)/tb.sv)
	python3 dv/gate/drop_reset.py $(if $(GATE_UNIT),,--instance $(GATE_BUG_UNIT)) \
	  $(lastword $(GATE_NETLISTS)) $(GATE_RESET_DIR)/bug.v
	$(call gate_reset_build,netlist,$(GATE_NETLISTS))
	$(call gate_reset_build,bug,$(filter-out $(lastword $(GATE_NETLISTS)),$(GATE_NETLISTS)) $(GATE_RESET_DIR)/bug.v)
	$(call gate_reset_run,netlist); grep -q 'kok_gate_reset: PASS' $(GATE_RESET_DIR)/netlist.log
	$(call gate_reset_run,bug); if grep -q 'kok_gate_reset: FAIL' $(GATE_RESET_DIR)/bug.log; \
	  then echo "gate-reset: $(GATE_BUG_NAME) tied off is caught"; \
	  else echo "gate-reset: $(GATE_BUG_NAME) tied off is not caught"; exit 1; fi

# With SIM_TRACE=1 the netlist model traces the top ports only.
GATE_SIM := $(GATE_DIR)/kok_sim
GATE_SIM_OBJ := $(GATE_DIR)/kok_sim.obj
GATE_SIM_JOBS ?= 2

$(GATE_SIM): $(GATE_NETLISTS) $(GATE_MACROS) $(SIM_SOURCES) $(SIM_HEADERS)
	$(call gate_inputs_present,$(GATE_NETLISTS) $(GATE_CELLS))
	mkdir -p $(GATE_DIR)
	verilator --cc --exe --build --build-jobs $(GATE_SIM_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-SPECIFYIGN $(if $(SIM_TRACE),--trace --trace-depth 1) --top-module kok_vpu \
	  --Mdir $(GATE_SIM_OBJ) -o $(abspath $(GATE_SIM)) $(GATE_MACROS) $(GATE_NETLISTS) $(GATE_CELLS) -MAKEFLAGS "$(SIM_OPT)" \
	  -CFLAGS "-std=c++17 $(filter-out -DKOK_SIM_BACKDOOR,$(SIM_DEFINES)) -I$(abspath dv/sim) -I$(abspath dv/model)" \
	  $(abspath $(SIM_SOURCES))

gate-test: $(GATE_SIM) tests/$(GATE_PROGRAM).elf tests/$(GATE_PROGRAM).commits
	./$(GATE_SIM) --elf tests/$(GATE_PROGRAM).elf --commits tests/$(GATE_PROGRAM).commits \
	  --seed $(SEED) | tee $(GATE_DIR)/test.log | tail -3
	grep -q 'kok_sim: PASS' $(GATE_DIR)/test.log

# LAYOUT
# The OpenROAD flow lays out each part alone, from its netlist of make synth
# and the same config and SDC, into build/$(BUILD)/pnr/<part>. Units of up to
# about 40,000 cells are laid out whole. PNR_TOP=<unit or submodule> lays out
# one part. A part is laid out again from a clean start whenever its netlist,
# the config, the SDC or the corner report script is newer.
.PHONY: pnr
PNR_PARTS_small := kok_sequencer kok_rename kok_rob
PNR_PARTS_large := kok_sequencer kok_rename kok_rob
# These units are too large to lay out whole and have no split yet, so a run
# of the whole build fails while any is left.
PNR_MISSING := kok_issue kok_lane kok_xlu kok_vlsu kok_lbuf kok_vpu
PNR_TOP ?=
PNR_PARTS := $(if $(PNR_TOP),$(PNR_TOP),$(PNR_PARTS_$(BUILD)))
PNR_DIR := $(BUILD_DIR)/pnr
# Each run may map at most this many gigabytes, so a runaway run fails
# instead of starving the machine. About 60,000 cells need 18 GB on ASAP7,
# so a part past about 25,000 cells may need a higher limit.
PNR_MEMORY_GB ?= 8
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_DIR)/$(1) \
  BUILD=$(BUILD) DESIGN_NAME=$(1) NUM_CORES=2 \
  SYNTH_NETLIST_FILES=$(CURDIR)/$(call synth_results,$(1))/1_2_yosys.v

.PRECIOUS: $(SYNTH_DIR)/%/synth.done
$(PNR_DIR)/%/pnr.done: $(SYNTH_DIR)/%/synth.done syn/config.mk syn/constraint.sdc syn/corners.tcl
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	TMPDIR=/tmp /usr/bin/time -v -o $(PNR_DIR)/$*/time.txt prlimit --as=$$(($(PNR_MEMORY_GB) << 30)) \
	  $(call pnr_flow,$*) $(CURDIR)/$(PNR_DIR)/$*/logs/asap7/$*/base/6_report.log
	touch $@

# Parts are laid out one after another. A part that fails leaves the others
# to run, and the report then fails on its missing reports.
pnr:
	@status=0; for part in $(PNR_PARTS); do \
	  $(MAKE) --no-print-directory $(PNR_DIR)/$$part/pnr.done || status=1; \
	done; \
	python3 scripts/pnr_report.py $(foreach part,$(PNR_PARTS),$(PNR_DIR)/$(part)) || status=1; \
	$(if $(PNR_TOP),,echo "not laid out: $(PNR_MISSING)"; status=1;) \
	exit $$status
