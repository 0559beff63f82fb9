# planted faults of dv/mutants/mutants.tsv, each built and run on its own copy under build/mutants

# units whose rows are in the rule, a unit joins once its own tests pass
MUTANTS_UNITS ?= ing arb msx sym spc fv out
MUTANTS_JOBS ?= 3

# rows whose test is on a unit bench, run in CI
MUTANTS_CI_BENCHES := fv spc
MUTANTS_CI_JOBS ?= 2
MUTANTS_CI_BUILD_JOBS ?= 2

.PHONY: mutants mutants-baseline mutants-ci

mutants:
	@mkdir -p build/mutants
	@dv/mutants/run.sh -c -j $(MUTANTS_JOBS) -u "$(MUTANTS_UNITS)" all

mutants-baseline:
	@mkdir -p build/mutants
	@dv/mutants/run.sh baseline

mutants-ci:
	@mkdir -p build/mutants_ci
	@MUTANT_BUILD=$(CURDIR)/build/mutants_ci MUTANT_BUILD_JOBS=$(MUTANTS_CI_BUILD_JOBS) \
	  dv/mutants/run.sh -c -j $(MUTANTS_CI_JOBS) -b "$(MUTANTS_CI_BENCHES)" all
