UNIT_FV_BUILD ?= build/unit_fv
UNIT_FV_RUNS ?= random:101 random:102 burst:201 flip:301 snap:401 exp:501 wide:601 venue:1:400000
UNIT_FV_ITEMS ?= 20000
UNIT_FV_VFLAGS ?=

UNIT_FV_C := dv/c/sfh_model.c dv/c/sfh_venue.c dv/c/sfh_dpi.c dv/unit/fv/tb_sfh_fv_dpi.c

# the C files are built with gcc as C11, because Verilator would compile them as C++
UNIT_FV_FLAGS := --binary --assert --timing -j $(NPROC) $(TB_OPT_VFLAGS) --top-module tb_sfh_fv --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -Irtl/include

.PHONY: unit-fv
unit-fv:
	@test -f rtl/fv/fv.f || { echo "FAIL unit_fv: rtl/fv/fv.f not found"; exit 1; }
	@mkdir -p $(UNIT_FV_BUILD)/lib $(UNIT_FV_BUILD)/cov
	@vltstd=$$(verilator --getenv VERILATOR_ROOT)/include/vltstd; \
	for src in $(UNIT_FV_C); do \
		gcc -std=c11 -O2 -Wall -Wextra -Idv/c -I$$vltstd -c $$src -o $(UNIT_FV_BUILD)/lib/$$(basename $$src .c).o \
			|| { echo "FAIL unit_fv: $$src does not compile"; exit 1; }; \
	done
	@rm -f $(UNIT_FV_BUILD)/lib/libsfh_dv.a && ar rcs $(UNIT_FV_BUILD)/lib/libsfh_dv.a $(UNIT_FV_BUILD)/lib/*.o
	@# the archive reaches the link through -LDFLAGS, which the generated makefile does not track
	@rm -f $(UNIT_FV_BUILD)/obj/tb_sfh_fv
	@verilator $(UNIT_FV_FLAGS) $(UNIT_FV_VFLAGS) -LDFLAGS "$(CURDIR)/$(UNIT_FV_BUILD)/lib/libsfh_dv.a -lm" \
		--Mdir $(UNIT_FV_BUILD)/obj -o tb_sfh_fv \
		dv/tb/sfh_dpi_pkg.sv -f rtl/common/common.f -f rtl/fv/fv.f dv/unit/fv/tb_sfh_fv.sv \
		> $(UNIT_FV_BUILD)/build.log 2>&1 || { cat $(UNIT_FV_BUILD)/build.log; echo "FAIL unit_fv: build"; exit 1; }
	@status=0; \
	for run in $(UNIT_FV_RUNS); do \
		test=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; items=$(UNIT_FV_ITEMS); case "$$rest" in *:*) items=$${rest#*:} ;; esac; \
		rm -f $(UNIT_FV_BUILD)/cov/$$test.$$seed.dat; \
		timeout 300 $(UNIT_FV_BUILD)/obj/tb_sfh_fv +test=$$test +seed=$$seed +items=$$items \
			+verilator+rand+reset+2 +verilator+seed+$$seed +verilator+coverage+file+$(UNIT_FV_BUILD)/cov/$$test.$$seed.dat \
			> $(UNIT_FV_BUILD)/$$test.$$seed.log 2>&1; \
		line=$$(grep -E '^(PASS|FAIL) ' $(UNIT_FV_BUILD)/$$test.$$seed.log | tail -1); \
		if [ -z "$$line" ]; then line="FAIL unit_fv_$$test: seed $$seed: no result line"; fi; \
		echo "$$line"; \
		case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

