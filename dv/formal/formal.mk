FORMAL_BUILD ?= build/formal
FORMAL_PROOFS ?= lost dup order progress sched
FORMAL_JOBS ?= 3
FORMAL_TIMEOUT ?= 600
SBY ?= sby
FORMAL_KNOWN ?= $(shell sed -n 's/^\([a-z_]*\):.*/\1/p' dv/formal/known_issues.txt)

# guards per run, in seconds of wall time on a loaded machine
FORMAL_TIMEOUT_lost.bmc ?= 1500
FORMAL_TIMEOUT_dup.bmc ?= 1200
FORMAL_TIMEOUT_order.bmc ?= 900

formal_has = $(shell grep -qx '$(2)' dv/formal/sfh_arb_fml_$(1).sby && echo $(1).$(2))
FORMAL_RUNS = $(foreach task,bmc prove prove_timed cover,$(foreach proof,$(FORMAL_PROOFS),$(call formal_has,$(proof),$(task))))
FORMAL_RESULTS = $(FORMAL_RUNS:%=$(FORMAL_BUILD)/%.result)

.PHONY: formal formal-runs

# at most FORMAL_JOBS solver runs at once, the bounded proofs first because they take longest
formal:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $(FORMAL_RESULTS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f dv/formal/formal.mk -j $(FORMAL_JOBS) formal-runs; \
	cat $(FORMAL_RESULTS); \
	echo "formal: $$(( $$(date +%s) - start )) s wall, load average $$(cut -d' ' -f1-3 /proc/loadavg)"; \
	test $(words $(FORMAL_RUNS)) -eq $$(cat $(FORMAL_RESULTS) 2>/dev/null | grep -c '^\(PASS\|KNOWN\) ')

formal-runs: $(FORMAL_RESULTS)

$(FORMAL_BUILD)/%.result:
	@proof=$(basename $*); task=$(patsubst .%,%,$(suffix $*)); \
	guard=$(or $(FORMAL_TIMEOUT_$*),$(FORMAL_TIMEOUT)); \
	log=$(FORMAL_BUILD)/$${proof}_$$task.log; \
	rm -rf $(CURDIR)/$(FORMAL_BUILD)/$${proof}_$$task; \
	( cd dv/formal && MAKEFLAGS= timeout $$guard nice $(SBY) -f sfh_arb_fml_$$proof.sby $$task \
		-d $(CURDIR)/$(FORMAL_BUILD)/$${proof}_$$task > $(CURDIR)/$$log 2>&1 ); rc=$$?; \
	took=$$(sed -n 's/.*summary: Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* (\([0-9]*\)).*/\1/p' $$log | tail -1); \
	if [ $$rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then \
		echo "PASS formal_$${proof}_$$task ($${took} s)" > $@; \
	elif echo " $(FORMAL_KNOWN) " | grep -q " $${proof}_$$task " && grep -q "DONE (FAIL, rc=2)" $$log; then \
		echo "KNOWN formal_$${proof}_$$task: listed in dv/formal/known_issues.txt, see $$log" > $@; \
	elif [ $$rc -eq 124 ]; then \
		echo "FAIL formal_$${proof}_$$task: no result within the guard of $$guard s, see $$log" > $@; \
	else \
		echo "FAIL formal_$${proof}_$$task: rc $$rc, see $$log" > $@; \
	fi
