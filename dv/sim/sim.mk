BUILD ?= large
SIM_DIR := build/$(BUILD)
SIM_BIN := $(SIM_DIR)/kok_sim
SIM_OBJ := $(SIM_DIR)/kok_sim.obj
SIM_CFG := rtl/pkg/$(BUILD)/kok_cfg_pkg.sv

sim_param = $(shell sed -n 's/.*localparam int unsigned $(1) = \([0-9][0-9]*\);.*/\1/p' $(SIM_CFG))

SIM_DEFINES := -DKOK_VLEN=$(call sim_param,VLEN) \
  -DKOK_READ_IDS=$(call sim_param,READ_IDS) \
  -DKOK_WRITES_OUTSTANDING=$(call sim_param,WRITES_OUTSTANDING)
SIM_DEFINES += -DKOK_SIM_BACKDOOR

# The model's own tools carry their own main.
SIM_SOURCES := $(wildcard dv/sim/*.cpp) \
  $(filter-out dv/model/replay.cpp dv/model/selftest.cpp,$(wildcard dv/model/*.cpp))
SIM_HEADERS := $(wildcard dv/sim/*.h dv/model/*.h)
SIM_TB := dv/sim/kok_backdoor.sv
SIM_RTL := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f')

# Logs for kok_sim need both -l and --log-commits, because trap records and
# instructions that trap as illegal appear only in the instruction trace.
# Spike from the pip package needs dtc (Debian device-tree-compiler).
SIM_SPIKE_FLAGS = --isa=rv64im_zicsr_zve64x_zvl$(call sim_param,VLEN)b -l --log-commits

# The evaluation code is compiled at -O1 and the construction and trace set-up
# code at -O0. At -O2 a large-build source file took six times as long to
# compile as at -O1. Verilator groups the C++ into a few compile units per
# build job, so the jobs follow the cores, or the test runner's job count.
SIM_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
SIM_JOBS ?= $(shell nproc)
# Waveform tracing (kok_sim --vcd) is built in only with SIM_TRACE=1,
# because its code is about a sixth of the model's C++.
SIM_TRACE ?=

.PHONY: sim

sim: $(SIM_BIN)

$(SIM_BIN): $(SIM_SOURCES) $(SIM_HEADERS) $(SIM_RTL) $(SIM_TB) dv/sim/sim.mk
	@mkdir -p $(SIM_DIR)
	@test -n "$(call sim_param,VLEN)" || { echo "sim: no VLEN in $(SIM_CFG)"; exit 1; }
	verilator --cc --exe --build --build-jobs $(SIM_JOBS) -Wno-fatal -Wno-lint -Wno-style \
	  --top-module kok_vpu --assert $(if $(SIM_TRACE),--trace) $(COVERAGE_SIM_FLAGS) \
	  --x-assign unique --x-initial unique \
	  --Mdir $(SIM_OBJ) -o $(abspath $(SIM_BIN)) \
	  -f rtl/$(BUILD).f -f rtl/checks.f $(SIM_TB) \
	  -MAKEFLAGS "$(SIM_OPT)" \
	  -CFLAGS "-std=c++17 $(SIM_DEFINES) -I$(abspath dv/sim) -I$(abspath dv/model)" \
	  $(abspath $(SIM_SOURCES))
