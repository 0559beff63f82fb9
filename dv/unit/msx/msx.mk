UNIT_MSX_BUILD ?= build/unit_msx
UNIT_MSX_RUNS ?= cut_short:1 cut_short:2

UNIT_MSX_FLAGS := --binary --assert --timing -j $(NPROC) --top-module tb_sfh_msx --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Irtl/include

.PHONY: unit-msx
unit-msx:
	@mkdir -p $(UNIT_MSX_BUILD)
	@verilator $(UNIT_MSX_FLAGS) --Mdir $(UNIT_MSX_BUILD)/obj -o tb_sfh_msx \
		-f rtl/common/common.f -f rtl/msx/msx.f dv/checkers/sfh_msx_chk.sv dv/checkers/sfh_msx_bind.sv \
		dv/unit/msx/tb_sfh_msx.sv > $(UNIT_MSX_BUILD)/build.log 2>&1 || \
		{ cat $(UNIT_MSX_BUILD)/build.log; echo "FAIL unit_msx: build"; exit 1; }
	@status=0; \
	for run in $(UNIT_MSX_RUNS); do \
		test=$${run%%:*}; seed=$${run#*:}; \
		timeout 120 $(UNIT_MSX_BUILD)/obj/tb_sfh_msx +test=$$test +seed=$$seed \
			+verilator+rand+reset+2 +verilator+seed+$$seed > $(UNIT_MSX_BUILD)/$$test.$$seed.log 2>&1; \
		line=$$(grep -E '^(PASS|FAIL) ' $(UNIT_MSX_BUILD)/$$test.$$seed.log | tail -1); \
		if [ -z "$$line" ]; then line="FAIL unit_msx_$$test: seed $$seed: no result line"; fi; \
		if grep -q -E '^%Error|Assertion failed' $(UNIT_MSX_BUILD)/$$test.$$seed.log; then \
			line="FAIL unit_msx_$$test: seed $$seed: assertion failed"; fi; \
		echo "$$line"; \
		case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status
