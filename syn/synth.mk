SYN_BUILDS := default no_lineb no_spec
SYN_DIR := build/syn
SYN_CORES ?= 2
# the flow names its netlist and SDC as two targets of one recipe, so under -j it runs Yosys twice
SYN_ORFS = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  NUM_CORES=$(SYN_CORES)

.PHONY: synth syn-ram-check syn-check-tools

# the whole block of each build, stitched from its units; builds run one after another, even under make -j
synth: syn-ram-check
	@for build in $(SYN_BUILDS); do $(MAKE) --no-print-directory syn-top-$$build || exit 1; done

syn-check-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@for tool in yosys openroad iverilog vvp python3 /usr/bin/time flock; do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; done

syn-ram-check: syn-check-tools
	syn/asap7/sim/run_ram_check.sh $(CURDIR) $(SYN_DIR)/ram_check

# out-of-context units
SYN_UNIT_DIR := build/syn/units
SYN_UNIT_CORES ?= 1
SYN_UNIT_ORFS = $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  NUM_CORES=$(SYN_UNIT_CORES)
SYN_UNITS_default := ing arb sym msx fv out spc ing_r
# SFH_NO_LINEB only removes u_ing_b in sfh_top, so no unit netlist changes
SYN_UNITS_no_lineb :=
SYN_UNITS_no_spec := spc

# the recovery ingress is sfh_ing elaborated with LINE 2, so u_ing_r has its own netlist
SYN_UNIT_MODULE_ing_r := ing
SYN_UNIT_PARAMS_ing_r := LINE 2
syn-unit-module = $(or $(SYN_UNIT_MODULE_$(1)),$(1))
syn-unit-flow = SFH_UNIT=$(call syn-unit-module,$(1))$(if $(SYN_UNIT_PARAMS_$(1)), VERILOG_TOP_PARAMS="$(SYN_UNIT_PARAMS_$(1))")
SYN_UNIT_SETUP := $(wildcard syn/config.mk syn/constraint.sdc syn/canonicalize.tcl syn/asap7/*.v)
SYN_TIMING_SETUP := syn/repair.tcl syn/sta.tcl syn/data_pins.tcl

# another copy of the RTL, given as the folder that holds its rtl/, is timed under its own tag
SYN_UNIT_SOURCE ?=
SYN_UNIT_TAG ?=

.PHONY: syn-units $(addprefix syn-units-,$(SYN_BUILDS)) syn-units-tagged

syn-units:
	@for build in $(SYN_BUILDS); do $(MAKE) --no-print-directory -j2 syn-units-$$build || exit 1; done
	python3 syn/summarize.py $(SYN_UNIT_DIR)/summary.txt \
	  $(foreach b,$(SYN_BUILDS),$(foreach u,$(SYN_UNITS_$(b)),$(b):$(u)=$(SYN_UNIT_DIR)/$(b)/$(u)))

# arguments: folder, build, unit, unit synthesized before it, RTL folder
# Yosys runs under a lock, so unit runs never hold more than one Yosys between them
define syn-unit-rules
$(SYN_UNIT_DIR)/$(1)/$(3)/synth.done: $(wildcard $(5)/rtl/common/*.v $(5)/rtl/include/*.vh \
  $(5)/rtl/$(call syn-unit-module,$(3))/*) \
  $(SYN_UNIT_SETUP) | syn-check-tools $(if $(4),$(SYN_UNIT_DIR)/$(1)/$(4)/synth.done)
	@mkdir -p $$(@D)
	rm -f $$@
	cd $$(@D) && flock $(CURDIR)/$(SYN_UNIT_DIR)/yosys.lock $$(SYN_UNIT_ORFS) \
	  SFH_BUILD=$(2) $(call syn-unit-flow,$(3)) SFH_SOURCE=$(5) synth > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	cp $$(@D)/results/asap7/sfh_$(call syn-unit-module,$(3))_$(2)/base/1_2_yosys.v $$(@D)/netlist.v
	cd $$(@D) && $$(SYN_UNIT_ORFS) SFH_BUILD=$(2) $(call syn-unit-flow,$(3)) SFH_SOURCE=$(5) print-LIB_FILES | sed -n 's/^LIB_FILES: *//p' > libs.txt
	@test -s $$(@D)/libs.txt || { echo "synth: no liberty files for $(3) in $(1)"; exit 1; }
	cd $$(@D) && yosys -q -l stat.log -p "read_liberty -lib $$$$(cat libs.txt); \
	  read_verilog netlist.v; hierarchy -top sfh_$(call syn-unit-module,$(3)); \
	  tee -q -o stat.json stat -json $$$$(for lib in $$$$(cat libs.txt); do printf -- '-liberty %s ' $$$$lib; done)"
	touch $$@

$(SYN_UNIT_DIR)/$(1)/$(3)/timing.done: $(SYN_UNIT_DIR)/$(1)/$(3)/synth.done $(SYN_TIMING_SETUP)
	rm -f $$@ $$(@D)/timing.txt $$(@D)/paths.txt $$(@D)/summary.txt $$(@D)/buffered.v
	cd $$(@D) && SFH_REPORT=timing.txt SFH_PATHS=paths.txt SFH_NETLIST=buffered.v \
	  SFH_LOOP_NETS="$(if $(filter fv,$(3)),fv_prev_s17* u_loop/fv_prev_s17*)" \
	  /usr/bin/time -v -o repair.time $$(SYN_UNIT_ORFS) SFH_BUILD=$(2) $(call syn-unit-flow,$(3)) SFH_SOURCE=$(5) \
	  run RUN_SCRIPT=$(abspath syn/repair.tcl) > repair.log 2>&1 || { tail -30 $$(@D)/repair.log; exit 1; }
	@! grep -E "^\[?ERROR|^Error" $$(@D)/repair.log || { echo "synth: openroad errors in $(3) of $(1)"; exit 1; }
	@test -s $$(@D)/paths.txt || { echo "synth: no path report for $(3) of $(1)"; exit 1; }
	@test -s $$(@D)/buffered.v || { echo "synth: no buffered netlist for $(3) of $(1)"; exit 1; }
	touch $$@

$(SYN_UNIT_DIR)/$(1)/$(3)/summary.txt: $(SYN_UNIT_DIR)/$(1)/$(3)/timing.done syn/summarize.py
	python3 syn/summarize.py $$@ $(1):$(3)=$$(@D)
endef

syn-unit-chain = $(if $(3),$(eval $(call syn-unit-rules,$(1),$(2),$(firstword $(3)),$(4),$(5)))$(call \
  syn-unit-chain,$(1),$(2),$(wordlist 2,99,$(3)),$(firstword $(3)),$(5)))

$(foreach b,$(SYN_BUILDS),$(call syn-unit-chain,$(b),$(b),$(SYN_UNITS_$(b)),,$(CURDIR)))

$(addprefix syn-units-,$(SYN_BUILDS)): syn-units-%:
	@$(if $(SYN_UNITS_$*),$(MAKE) --no-print-directory -j2 $(foreach u,$(SYN_UNITS_$*),$(SYN_UNIT_DIR)/$*/$(u)/summary.txt), \
	  echo "synth: the $* build changes no unit, its units are those of the default build")
	$(if $(SYN_UNITS_$*),python3 syn/summarize.py $(SYN_UNIT_DIR)/$*/summary.txt \
	  $(foreach u,$(SYN_UNITS_$*),$*:$(u)=$(SYN_UNIT_DIR)/$*/$(u)))

# the speculation controller of another RTL copy, both builds that change it
ifneq ($(SYN_UNIT_TAG),)
$(foreach b,default no_spec,$(call syn-unit-chain,$(SYN_UNIT_TAG)-$(b),$(b),spc,,$(abspath $(SYN_UNIT_SOURCE))))
endif

syn-units-tagged:
	@test -n "$(SYN_UNIT_TAG)" && test -d "$(SYN_UNIT_SOURCE)/rtl/spc" || { echo "synth: SYN_UNIT_TAG and SYN_UNIT_SOURCE with rtl/spc are needed"; exit 1; }
	@$(MAKE) --no-print-directory -j2 $(foreach b,default no_spec,$(SYN_UNIT_DIR)/$(SYN_UNIT_TAG)-$(b)/spc/summary.txt)
	python3 syn/summarize.py $(SYN_UNIT_DIR)/$(SYN_UNIT_TAG)-summary.txt \
	  $(foreach b,default no_spec,$(SYN_UNIT_TAG)-$(b):spc=$(SYN_UNIT_DIR)/$(SYN_UNIT_TAG)-$(b)/spc)

# hierarchical block: sfh_top synthesized with every unit a black box, then each unit's buffered netlist,
# buffered and sized again as a whole
SYN_TOP_DIR := build/syn/top
SYN_TOP_BLACKBOXES := sfh_ing sfh_arb sfh_msx sfh_sym sfh_spc sfh_fv sfh_out
SYN_TOP_INSTANCES_default := u_ing_a=ing u_ing_b=ing u_ing_r=ing_r u_arb=arb u_msx=msx u_sym=sym u_spc=spc \
  u_fv=fv u_out=out
SYN_TOP_INSTANCES_no_lineb := $(filter-out u_ing_b=%,$(SYN_TOP_INSTANCES_default))
SYN_TOP_INSTANCES_no_spec := $(SYN_TOP_INSTANCES_default)

# a unit that the build leaves unchanged comes from the default build
syn-top-folder = $(SYN_UNIT_DIR)/$(if $(filter $(2),$(SYN_UNITS_$(1))),$(1),default)/$(2)
syn-top-units = $(foreach i,$(SYN_TOP_INSTANCES_$(1)),$(word 1,$(subst =, ,$(i)))=$(call \
  syn-top-folder,$(1),$(word 2,$(subst =, ,$(i)))))

.PHONY: $(addprefix syn-top-,$(SYN_BUILDS))

$(addprefix syn-top-,$(SYN_BUILDS)): syn-top-%: syn-check-tools
	@$(MAKE) --no-print-directory -j2 $(sort $(foreach i,$(call syn-top-units,$*),$(word 2,$(subst =, ,$(i)))/summary.txt))
	@mkdir -p $(SYN_TOP_DIR)/$*
	cd $(SYN_TOP_DIR)/$* && $(SYN_UNIT_ORFS) SFH_BUILD=$* SYNTH_BLACKBOXES="$(SYN_TOP_BLACKBOXES)" \
	  ./results/asap7/sfh_$*/base/1_2_yosys.v > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	python3 syn/stitch.py $(SYN_TOP_DIR)/$*/results/asap7/sfh_$*/base/1_2_yosys.v $(SYN_TOP_DIR)/$*/stitched \
	  $(foreach i,$(call syn-top-units,$*),$(i)/buffered.v)
	rm -f $(SYN_TOP_DIR)/$*/timing.txt $(SYN_TOP_DIR)/$*/paths.txt $(SYN_TOP_DIR)/$*/summary.txt
	cd $(SYN_TOP_DIR)/$* && SFH_REPORT=timing.txt SFH_PATHS=paths.txt SFH_NETLISTS="$$(cat stitched/netlists.txt)" \
	  /usr/bin/time -v -o top.time $(SYN_ORFS) SFH_BUILD=$* run RUN_SCRIPT=$(abspath syn/top.tcl) \
	  > top.log 2>&1 || { tail -30 top.log; exit 1; }
	@! grep -E "^\[?ERROR|^Error" $(SYN_TOP_DIR)/$*/top.log || { echo "synth: openroad errors in the $* block"; exit 1; }
	@test -s $(SYN_TOP_DIR)/$*/paths.txt || { echo "synth: no path report for the $* block"; exit 1; }
	python3 syn/summarize.py --top $(SYN_TOP_DIR)/$*/summary.txt $*=$(SYN_TOP_DIR)/$* $(call syn-top-units,$*)

# layout in the stock flow, one unit and one build per run
PNR_DIR := build/pnr
PNR_BUILD ?= default
PNR_CORES ?= 2
PNR_SOURCE ?= $(CURDIR)
# the larger units stop after global and detailed placement
PNR_ROUTED := ing ing_r arb sym msx
PNR_PLACED := spc fv out
PNR_FLOW = nice $(MAKE) --no-print-directory -j1 -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  NUM_CORES=$(PNR_CORES) SFH_BUILD=$(PNR_BUILD) SFH_SOURCE=$(abspath $(PNR_SOURCE))

.PHONY: pnr $(addprefix pnr-,$(PNR_ROUTED) $(PNR_PLACED))

pnr:
	@status=0; for unit in $(PNR_ROUTED) $(PNR_PLACED); do $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	python3 syn/pnr.py --release $(PNR_DIR)/$(PNR_BUILD)/summary.txt \
	  $(foreach u,$(PNR_ROUTED) $(PNR_PLACED),$(u)=$(PNR_DIR)/$(PNR_BUILD)/$(u)) || status=1; exit $$status

$(addprefix pnr-,$(PNR_ROUTED) $(PNR_PLACED)): pnr-%: syn-check-tools
	@mkdir -p $(PNR_DIR)/$(PNR_BUILD)/$*
	cd $(PNR_DIR)/$(PNR_BUILD)/$* && $(PNR_FLOW) $(call syn-unit-flow,$*) \
	  $(if $(filter $*,$(PNR_ROUTED)),finish,place) > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	$(if $(filter $*,$(PNR_PLACED)),cd $(PNR_DIR)/$(PNR_BUILD)/$* && $(PNR_FLOW) $(call syn-unit-flow,$*) \
	  run RUN_SCRIPT=$(abspath syn/pnr.tcl) > report.log 2>&1 || { tail -30 report.log; exit 1; })
	python3 syn/pnr.py $(PNR_DIR)/$(PNR_BUILD)/$*/summary.txt $*=$(PNR_DIR)/$(PNR_BUILD)/$*
