UNIT_SPC_BUILD ?= build/unit_spc
UNIT_SPC_RUNS ?= cut_through:1 gap_in_order:2 gap_reverse_partial:3 walk_live:4 dr02_reverse_fill:5 \
	dr06_bad_append:6 dr08_gap_in_walk:7 lost_gap:8 session_change:9 random_a:101 random_b:102 random_c:103 \
	replay_rate:11 replay_chain:12 busy_finish:13 dr41_held_input:14 dr41_closing_gap:15 \
	noop_cut_bad:16
UNIT_SPC_TIME_LIMIT ?= 300
UNIT_SPC_KNOWN ?= dv/tests/known_failures.txt
UNIT_SPC_VFLAGS ?=
UNIT_SPC_SYMBOLS ?= 256

UNIT_SPC_C := dv/c/sfh_model.c dv/c/sfh_venue.c dv/c/sfh_dpi.c dv/unit/spc/sfh_spc_arb.c
UNIT_SPC_CHECKERS := $(wildcard dv/checkers/sfh_spc_*.sv dv/checkers/sfh_fv_*.sv)
UNIT_SPC_SV := dv/tb/sfh_dpi_pkg.sv dv/unit/spc/sfh_spc_arb_pkg.sv dv/unit/spc/tb_sfh_spc.sv

# the C files are built with gcc as C11, because Verilator would compile them as C++
UNIT_SPC_FLAGS := --binary --assert --timing -j $(NPROC) $(TB_OPT_VFLAGS) --top-module tb_sfh_spc --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Irtl/include
UNIT_SPC_SIZES := +define+SFH_BENCH_SYMBOLS=$(UNIT_SPC_SYMBOLS)

.PHONY: unit-spc
unit-spc:
	@test -f rtl/spc/spc.f || { echo "FAIL unit_spc: rtl/spc/spc.f not found"; exit 1; }
	@test -f rtl/fv/fv.f || { echo "FAIL unit_spc: rtl/fv/fv.f not found"; exit 1; }
	@mkdir -p $(UNIT_SPC_BUILD)/lib $(UNIT_SPC_BUILD)/logs $(UNIT_SPC_BUILD)/cov
	@vltstd=$$(verilator --getenv VERILATOR_ROOT)/include/vltstd; \
	for src in $(UNIT_SPC_C); do \
		gcc -std=c11 -O2 -Wall -Wextra -Idv/c -I$$vltstd -c $$src -o $(UNIT_SPC_BUILD)/lib/$$(basename $$src .c).o \
			|| { echo "FAIL unit_spc: $$src does not compile"; exit 1; }; \
	done
	@rm -f $(UNIT_SPC_BUILD)/lib/libsfh_spc_dv.a && ar rcs $(UNIT_SPC_BUILD)/lib/libsfh_spc_dv.a $(UNIT_SPC_BUILD)/lib/*.o
	@# the archive reaches the link through -LDFLAGS, which the generated makefile does not track
	@rm -f $(UNIT_SPC_BUILD)/obj/tb_sfh_spc
	@verilator $(UNIT_SPC_FLAGS) $(UNIT_SPC_SIZES) $(UNIT_SPC_VFLAGS) -LDFLAGS "$(CURDIR)/$(UNIT_SPC_BUILD)/lib/libsfh_spc_dv.a -lm" \
		--Mdir $(UNIT_SPC_BUILD)/obj -o tb_sfh_spc \
		-f rtl/common/common.f -f rtl/spc/spc.f -f rtl/fv/fv.f $(UNIT_SPC_CHECKERS) $(UNIT_SPC_SV) \
		> $(UNIT_SPC_BUILD)/build.log 2>&1 || { tail -n 40 $(UNIT_SPC_BUILD)/build.log; echo "FAIL unit_spc: build"; exit 1; }
	@pass=0; fail=0; status=0; \
	for run in $(UNIT_SPC_RUNS); do \
		test=$${run%%:*}; seed=$${run##*:}; log=$(UNIT_SPC_BUILD)/logs/$$test.$$seed.log; \
		rm -f $(UNIT_SPC_BUILD)/cov/$$test.$$seed.dat; \
		timeout $(UNIT_SPC_TIME_LIMIT) $(UNIT_SPC_BUILD)/obj/tb_sfh_spc +test=$$test +seed=$$seed \
			+verilator+rand+reset+2 +verilator+seed+$$seed +verilator+coverage+file+$(UNIT_SPC_BUILD)/cov/$$test.$$seed.dat \
			> $$log 2>&1; \
		line=$$(grep -E '^(PASS|FAIL) ' $$log | tail -1); \
		if [ -z "$$line" ]; then line="FAIL spc_$$test: seed $$seed: no result line (crash or time-out, see $$log)"; fi; \
		echo "$$line"; \
		case "$$line" in \
			PASS*) pass=$$((pass + 1)) ;; \
			*) fail=$$((fail + 1)); \
				if grep -qE "^spc_$$test([[:space:]]|$$)" $(UNIT_SPC_KNOWN) 2>/dev/null; then \
					echo "  known issue: $$(grep -E "^spc_$$test([[:space:]]|$$)" $(UNIT_SPC_KNOWN) | head -1)"; \
				else status=1; fi ;; \
		esac; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	exit $$status
