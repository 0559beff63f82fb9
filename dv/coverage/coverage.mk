COV_BUILD := build/coverage
COV_VFLAGS := --coverage-line --coverage-toggle --coverage-user dv/coverage/sfh_cov.vlt

# data of every top-level test of every build, then of every unit-bench run
COV_TOP_DATA = $(foreach b,$(TOP_BUILDS),$(foreach t,$(TOP_TESTS_$(b)),build/tb/$(b)/cov/$(firstword $(subst :, ,$(t))).dat))
COV_FV_DATA = $(foreach r,$(UNIT_FV_RUNS),$(UNIT_FV_BUILD)/cov/$(word 1,$(subst :, ,$(r))).$(word 2,$(subst :, ,$(r))).dat)
COV_SPC_DATA = $(foreach r,$(UNIT_SPC_RUNS),$(UNIT_SPC_BUILD)/cov/$(subst :,.,$(r)).dat)

.PHONY: coverage coverage-report

# The test builds carry no coverage, because it doubles their C++ and slows the runs six times, so the
# testbenches and unit benches are built again here with the coverage flags.
coverage:
	rm -rf build/tb $(UNIT_FV_BUILD) $(UNIT_SPC_BUILD)
	@$(MAKE) --no-print-directory test-top unit-fv unit-spc TB_COV_VFLAGS='$(COV_VFLAGS)' \
	  UNIT_FV_VFLAGS='$(COV_VFLAGS)' UNIT_SPC_VFLAGS='$(COV_VFLAGS)' || true
	@$(MAKE) --no-print-directory coverage-report

# a run that wrote no data fails the report, unless it is a listed known failure, which stops at its
# assertion before the data are written
coverage-report:
	@mkdir -p $(COV_BUILD)
	@missing=0; for f in $(COV_TOP_DATA) $(COV_FV_DATA) $(COV_SPC_DATA); do [ -s $$f ] && continue; \
	  key=$$(echo $$f | sed -n 's|^build/tb/\([a-z_]*\)/cov/\(.*\)\.dat$$|\1/\2|p' | sed 's|^default/||'); \
	  if [ -n "$$key" ] && grep -qE "^$$key( |$$)" dv/tests/known_failures.txt; then \
	    echo "coverage: no data in $$f, a listed known failure stopped before the end of its run"; \
	  else echo "coverage: no data in $$f"; missing=1; fi; done; [ $$missing -eq 0 ]
	verilator_coverage --write $(COV_BUILD)/merged.dat $$(for f in $(COV_TOP_DATA) $(COV_FV_DATA) $(COV_SPC_DATA); do \
	  [ -s $$f ] && echo $$f; done) \
	  > $(COV_BUILD)/merge.log 2>&1 || { cat $(COV_BUILD)/merge.log; exit 1; }
	python3 dv/coverage/cov_report.py $(COV_BUILD)/merged.dat --waivers dv/coverage/waivers.txt \
	  --known dv/tests/known_failures.txt --uncovered $(COV_BUILD)/uncovered.txt
