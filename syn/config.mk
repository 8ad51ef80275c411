export PLATFORM = asap7
export DESIGN_NAME ?= kok_vpu
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# SOURCES
# File list entries are relative to the repository root.
PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD ?= large
file_list = $(foreach entry,$(shell sed -e 's|//.*||' -e 's/^[[:space:]]*-f[[:space:]]*/@/' $(1)),$(if $(filter @%,$(entry)),$(call file_list,$(PROJECT_ROOT)/$(entry:@%=%)),$(PROJECT_ROOT)/$(entry)))

export VERILOG_FILES := $(call file_list,$(PROJECT_ROOT)/rtl/$(BUILD).f)
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
# FSM extraction and SAT-based resource sharing are skipped. On the large
# build the first spent over five minutes on the line buffer's fill index
# and the second over ten minutes, neither finishing. State encodings and
# shared operators are chosen in the RTL.
export SYNTH_ARGS = -noabc -nofsm -noshare
# ABC maps with one delay-driven pass and then sizes and buffers. The flow's
# default script repeats its restructuring five times and took over 15
# minutes on the small line buffer's 70,000 gates, too long for every unit
# of the large build in one run.
export ABC_AREA = 1
export SYNTH_CANONICALIZE_TCL = $(PROJECT_ROOT)/syn/keep_units.tcl
export ADDER_MAP_FILE :=

# The victim and detection-table age matrices unroll past the default
# limit of 4,000 loop iterations. A unit synthesized alone keeps its
# interface ports, which the frontend flattens into one port per signal.
export SYNTH_SLANG_ARGS = --unroll-limit=100000 --allow-toplevel-iface-ports

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# The RAM wrappers tile arrays over 4,096 bits onto these register file
# macros. The flow reads their liberty views as black boxes, so the
# simulation models of the same names in rtl/common are not synthesized.
RAM_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# LAYOUT
# Units are laid out at 40% core utilization, with room for the buffers and
# hold cells that timing repair adds at both corners.
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/corners.tcl
