SYN_BUILDS := default no_lineb no_spec
SYN_DIR := build/syn
SYN_CORES ?= 2
SYN_ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  NUM_CORES=$(SYN_CORES)

.PHONY: synth syn-ram-check syn-check-tools $(addprefix syn-,$(SYN_BUILDS))

# builds run one after another, even under make -j
synth: syn-ram-check
	@for build in $(SYN_BUILDS); do $(MAKE) --no-print-directory syn-$$build || exit 1; done
	python3 syn/summarize.py $(SYN_DIR)/summary.txt $(foreach b,$(SYN_BUILDS),$(b)=$(SYN_DIR)/$(b))

syn-check-tools:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point to OpenROAD-flow-scripts"; exit 1; }
	@for tool in yosys openroad iverilog vvp python3 /usr/bin/time; do \
	  command -v $$tool > /dev/null || { echo "synth: $$tool not found"; exit 1; }; done

syn-ram-check: syn-check-tools
	syn/asap7/sim/run_ram_check.sh $(CURDIR) $(SYN_DIR)/ram_check

$(addprefix syn-,$(SYN_BUILDS)): syn-%: syn-check-tools
	@mkdir -p $(SYN_DIR)/$*
	cd $(SYN_DIR)/$* && $(SYN_ORFS) SFH_BUILD=$* synth > flow.log 2>&1 || { tail -30 flow.log; exit 1; }
	cp $(SYN_DIR)/$*/results/asap7/sfh_$*/base/1_2_yosys.v $(SYN_DIR)/$*/sfh_top.v
	cd $(SYN_DIR)/$* && $(SYN_ORFS) SFH_BUILD=$* print-LIB_FILES | sed -n 's/^LIB_FILES: *//p' > libs.txt
	@test -s $(SYN_DIR)/$*/libs.txt || { echo "synth: no liberty files for $*"; exit 1; }
	cd $(SYN_DIR)/$* && yosys -q -l stat.log -p "read_liberty -lib $$(cat libs.txt); \
	  read_verilog sfh_top.v; hierarchy -top sfh_top; \
	  tee -q -o stat.json stat -json $$(for lib in $$(cat libs.txt); do printf -- '-liberty %s ' $$lib; done)"
	rm -f $(SYN_DIR)/$*/timing.txt $(SYN_DIR)/$*/paths.txt
	cd $(SYN_DIR)/$* && SFH_REPORT=timing.txt SFH_PATHS=paths.txt /usr/bin/time -v -o repair.time \
	  $(SYN_ORFS) SFH_BUILD=$* run RUN_SCRIPT=$(abspath syn/repair.tcl) > repair.log 2>&1 \
	  || { tail -30 $(SYN_DIR)/$*/repair.log; exit 1; }
	@! grep -E "^\[?ERROR|^Error" $(SYN_DIR)/$*/repair.log || { echo "synth: openroad errors in $*"; exit 1; }
	@test -s $(SYN_DIR)/$*/paths.txt || { echo "synth: no path report for $*"; exit 1; }
	python3 syn/summarize.py $(SYN_DIR)/$*/summary.txt $*=$(SYN_DIR)/$*
