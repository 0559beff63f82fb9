# planted faults of dv/mutants/mutants.tsv, each built and run on its own copy under build/mutants

# units whose rows are in the rule, a unit joins once its own tests pass
MUTANTS_UNITS ?= ing arb msx sym spc fv out
MUTANTS_JOBS ?= 3

.PHONY: mutants mutants-baseline

mutants:
	@mkdir -p build/mutants
	@dv/mutants/run.sh -c -j $(MUTANTS_JOBS) -u "$(MUTANTS_UNITS)" all

mutants-baseline:
	@mkdir -p build/mutants
	@dv/mutants/run.sh baseline
