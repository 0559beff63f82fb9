COV_BUILD := build/coverage
COV_VFLAGS := --coverage-line --coverage-toggle --coverage-user dv/coverage/sfh_cov.vlt

# data of every top-level test of every build, then of every unit-bench run
COV_TOP_DATA = $(foreach b,$(TOP_BUILDS),$(foreach t,$(TOP_TESTS_$(b)),build/tb/$(b)/cov/$(firstword $(subst :, ,$(t))).dat))
COV_FV_DATA = $(foreach r,$(UNIT_FV_RUNS),$(UNIT_FV_BUILD)/cov/$(word 1,$(subst :, ,$(r))).$(word 2,$(subst :, ,$(r))).dat)
COV_SPC_DATA = $(foreach r,$(UNIT_SPC_RUNS),$(UNIT_SPC_BUILD)/cov/$(subst :,.,$(r)).dat)

.PHONY: coverage coverage-report

coverage: test-top unit-fv unit-spc
	@$(MAKE) --no-print-directory coverage-report

# a run that wrote no data fails the report, whatever its test result was
coverage-report:
	@mkdir -p $(COV_BUILD)
	@missing=0; for f in $(COV_TOP_DATA) $(COV_FV_DATA) $(COV_SPC_DATA); do \
	  [ -s $$f ] || { echo "coverage: no data in $$f"; missing=1; }; done; [ $$missing -eq 0 ]
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_TOP_DATA) $(COV_FV_DATA) $(COV_SPC_DATA) \
	  > $(COV_BUILD)/merge.log 2>&1 || { cat $(COV_BUILD)/merge.log; exit 1; }
	python3 dv/coverage/cov_report.py $(COV_BUILD)/merged.dat --waivers dv/coverage/waivers.txt \
	  --known dv/tests/known_failures.txt --uncovered $(COV_BUILD)/uncovered.txt
