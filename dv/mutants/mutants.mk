# planted faults of dv/mutants/mutants.tsv, each built and run on its own copy under build/mutants

# units whose rows are in the rule, a unit joins once its own tests pass
MUTANTS_UNITS ?= ing arb msx sym spc fv out
MUTANTS_JOBS ?= 3

# rows whose test is on a unit bench, each built on its own copy
MUTANTS_CI_BENCHES := fv spc
MUTANTS_CI_JOBS ?= 2
MUTANTS_CI_BUILD_JOBS ?= 2

# rows on the top-level bench, all in one build behind a run-time select (+mutant=N)
MUTANTS_TOP_JOBS ?= 4

.PHONY: mutants mutants-baseline mutants-ci mutants-proofs mutants-top mutants-top-check

# properties that back a waiver, each proved in both builds of the speculation controller
MUTANTS_PROOF_READ := read_slang -I rtl/include rtl/spc/sfh_spc_decide.v dv/mutants/hold_class.sv \
  --top sfh_spc_decide

mutants:
	@mkdir -p build/mutants
	@dv/mutants/run.sh -c -j $(MUTANTS_JOBS) -u "$(MUTANTS_UNITS)" all

mutants-baseline:
	@mkdir -p build/mutants
	@dv/mutants/run.sh baseline

# a proof that finds no assertion to import is no proof
mutants-proofs:
	@mkdir -p build/mutants_proofs
	@for defines in "" "-D SFH_NO_SPEC"; do \
	  log=build/mutants_proofs/hold_class$${defines:+_no_spec}.log; \
	  if yosys -p "$(MUTANTS_PROOF_READ) $$defines; script dv/mutants/hold_class.ys" >$$log 2>&1 && \
	    grep -q 'Import proof for assert' $$log && grep -q 'SUCCESS' $$log; then \
	    echo "PASS hold_class $${defines:-default}"; \
	  else echo "FAIL hold_class $${defines:-default}, see $$log"; exit 1; fi; done

# the whole table: the unit-bench rows each on its own copy, the top-level rows in one schema build,
# then every row's result, the counts and the checks of the survivor list and the waiver limit
mutants-ci: mutants-proofs
	@mkdir -p build/mutants_ci build/mutants_top
	@rm -f build/mutants_ci/*/result build/mutants_top/*/result
	@MUTANT_BUILD=$(CURDIR)/build/mutants_ci MUTANT_BUILD_JOBS=$(MUTANTS_CI_BUILD_JOBS) \
	  dv/mutants/run.sh -j $(MUTANTS_CI_JOBS) -b "$(MUTANTS_CI_BENCHES)" all
	@MUTANT_BUILD=$(CURDIR)/build/mutants_top dv/mutants/schema.sh -j $(MUTANTS_TOP_JOBS) run
	@dv/mutants/run.sh -c tally $(CURDIR)/build/mutants_ci $(CURDIR)/build/mutants_top

mutants-top:
	@mkdir -p build/mutants_top
	@dv/mutants/schema.sh -c -j $(MUTANTS_TOP_JOBS) run

# lint of the schema copy, and every rewritten module proved equal to its plain copy and to rtl/
mutants-top-check:
	@mkdir -p build/mutants_top
	@dv/mutants/schema.sh -j $(MUTANTS_TOP_JOBS) check
