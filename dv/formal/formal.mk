FORMAL_BUILD ?= build/formal
FORMAL_PROOFS ?= order lost dup progress sched
FORMAL_TIMEOUT ?= 540
SBY ?= sby
FORMAL_KNOWN ?= $(shell sed -n 's/^\([a-z_]*\):.*/\1/p' dv/formal/known_issues.txt)

.PHONY: formal

# each task runs one solver process, and the proofs of a task run side by side; a proof runs
# only the tasks its .sby file lists
formal:
	@command -v $(SBY) > /dev/null || { echo "FAIL formal: $(SBY) not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@status=0; \
	for task in prove prove_timed bmc cover; do \
		pids=""; \
		for proof in $(FORMAL_PROOFS); do \
			grep -qx "$$task" dv/formal/sfh_arb_fml_$$proof.sby || continue; \
			rm -rf $(CURDIR)/$(FORMAL_BUILD)/$${proof}_$$task; \
			( cd dv/formal && timeout $(FORMAL_TIMEOUT) $(SBY) -f sfh_arb_fml_$$proof.sby $$task \
				-d $(CURDIR)/$(FORMAL_BUILD)/$${proof}_$$task > $(CURDIR)/$(FORMAL_BUILD)/$${proof}_$$task.log 2>&1 ) & \
			pids="$$pids $$!:$$proof"; \
		done; \
		for entry in $$pids; do \
			pid=$${entry%%:*}; proof=$${entry##*:}; \
			wait $$pid; rc=$$?; \
			log=$(FORMAL_BUILD)/$${proof}_$$task.log; \
			took=$$(sed -n 's/.*summary: Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* (\([0-9]*\)).*/\1/p' $$log | tail -1); \
			if [ $$rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" $$log; then \
				echo "PASS formal_$${proof}_$$task ($${took} s)"; \
			elif echo " $(FORMAL_KNOWN) " | grep -q " $${proof}_$$task " && grep -q "DONE (FAIL, rc=2)" $$log; then \
				echo "KNOWN formal_$${proof}_$$task: listed in dv/formal/known_issues.txt, see $$log"; \
			else \
				echo "FAIL formal_$${proof}_$$task: rc $$rc, see $$log"; \
				status=1; \
			fi; \
		done; \
	done; \
	exit $$status
