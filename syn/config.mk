SFH_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SFH_BUILD ?= default

# SFH_UNIT selects one unit as its own design, and SFH_SOURCE may point to another copy of rtl/
SFH_UNIT ?=
SFH_SOURCE ?= $(SFH_ROOT)

SFH_DEFINES_default :=
SFH_DEFINES_no_lineb := -DSFH_NO_LINEB
SFH_DEFINES_no_spec := -DSFH_NO_SPEC

SFH_UNITS := $(if $(SFH_UNIT),$(SFH_UNIT),ing arb msx sym spc fv out)
SFH_RTL_LISTS := $(SFH_SOURCE)/rtl/common/common.f $(foreach u,$(SFH_UNITS),$(SFH_SOURCE)/rtl/$(u)/$(u).f)
SFH_RAM_MODELS := rtl/common/sfh_ram_sp.v rtl/common/sfh_ram_1r1w.v

export DESIGN_NAME = $(if $(SFH_UNIT),sfh_$(SFH_UNIT),sfh_top)
export DESIGN_NICKNAME = $(if $(SFH_UNIT),sfh_$(SFH_UNIT)_$(SFH_BUILD),sfh_$(SFH_BUILD))
export PLATFORM = asap7

# the generic RAM wrappers are replaced by their macro mappings
export VERILOG_FILES = $(addprefix $(SFH_SOURCE)/,$(filter-out $(SFH_RAM_MODELS),$(sort $(shell cat $(SFH_RTL_LISTS))))) \
  $(if $(SFH_UNIT),,$(SFH_SOURCE)/rtl/top/sfh_top.v) \
  $(SFH_ROOT)/syn/asap7/sfh_ram_sp.v \
  $(SFH_ROOT)/syn/asap7/sfh_ram_1r1w.v
export VERILOG_INCLUDE_DIRS = $(SFH_SOURCE)/rtl/include
export VERILOG_DEFINES = $(SFH_DEFINES_$(SFH_BUILD))
export SDC_FILE = $(SFH_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
# only the RAM wrappers hold memories, every other array is flops
export SYNTH_SLANG_ARGS = --unroll-limit 100000 --no-implicit-memories
export SYNTH_CANONICALIZE_TCL = $(SFH_ROOT)/syn/canonicalize.tcl
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export ADDER_MAP_FILE :=

# memory macros
SFH_MACROS := $(basename $(notdir $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram*.lef $(FLOW_HOME)/platforms/asap7/lef/fakeregfile*.lef)))
export ADDITIONAL_LEFS = $(foreach m,$(SFH_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SFH_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# layout
export CORE_UTILIZATION = 40
export PRE_FLOORPLAN_TCL = $(SFH_ROOT)/syn/data_pins.tcl
export PRE_MACRO_PLACE_TCL = $(SFH_ROOT)/syn/data_pins.tcl
export POST_FINAL_REPORT_TCL = $(SFH_ROOT)/syn/pnr.tcl
