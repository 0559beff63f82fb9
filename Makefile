SHELL := /bin/bash
.DEFAULT_GOAL := all

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

UNITS := ing arb msx sym spc fv out
RTL_F := rtl/common/common.f $(foreach u,$(UNITS),rtl/$(u)/$(u).f)
RTL_TOP := rtl/top/sfh_top.v
RTL_SRCS := $(shell cat $(RTL_F) 2>/dev/null) $(RTL_TOP)
LINT_VLT_ALL := $(wildcard rtl/*/*.vlt)
RTL_FLAGS := -Irtl/include $(addprefix -f ,$(RTL_F)) $(RTL_TOP)

# shipped builds and their defines
BUILDS := default no_spec no_lineb
DEFS_default :=
DEFS_no_spec := -DSFH_NO_SPEC
DEFS_no_lineb := -DSFH_NO_LINEB

.PHONY: all lint lint-regs elab test model clean $(addprefix lint-,$(BUILDS)) $(addprefix elab-,$(BUILDS))

all: lint test elab

# lint
lint: $(addprefix lint-,$(BUILDS)) lint-regs

# the register header must match the register map
lint-regs:
	python3 sw/gen_regs_header.py --check

$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $*: verilator"
	$(VERILATOR) --lint-only -Wall $(DEFS_$*) $(LINT_VLT_ALL) $(RTL_FLAGS) --top-module sfh_top
	@echo "lint $*: slang"
	$(SLANG) --quiet -Werror $(DEFS_$*) $(RTL_FLAGS) --top sfh_top

# elaboration checks
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p build/elab
	$(YOSYS) -l build/elab/$*.log \
	  -p "read_slang --unroll-limit 100000 $(DEFS_$*) -Irtl/include $(RTL_SRCS) --top sfh_top; script syn/elab.ys" > /dev/null || { grep -E -i "error|warning" build/elab/$*.log | head -40; exit 1; }
	@! grep -E "warning:|Warning:" build/elab/$*.log || { echo "elab $*: warnings in the log"; exit 1; }
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# simulation
test: test-top unit-fv unit-spc unit-msx model-selftest accuracy

include dv/coverage/coverage.mk
include dv/tests.mk
include dv/unit/fv/fv.mk
include dv/unit/spc/spc.mk
include dv/unit/msx/msx.mk
include dv/formal/formal.mk
include dv/accuracy/accuracy.mk
include syn/synth.mk
include dv/mutants/mutants.mk

MODEL_CC := gcc -std=c11 -O2 -Wall -Wextra
.PHONY: model-selftest
model-selftest:
	@mkdir -p build/model
	$(MODEL_CC) -o build/model/selftest dv/c/sfh_model_selftest.c dv/c/sfh_model.c dv/c/sfh_venue.c -lm
	build/model/selftest

# protocol models, run outside CI
model:
	dv/proto/run_model.sh dv/proto/sfh_gap_protocol.m build/proto/gap
	dv/proto/run_model.sh dv/proto/sfh_speculation.m build/proto/speculation

clean:
	rm -rf build
