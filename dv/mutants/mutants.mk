# ============================================================================
# mutants.mk
# Deliberate one-line RTL faults run against their tests
# ============================================================================

# The rows of dv/mutants/mutants.tsv are deliberate test bugs. Each is applied
# to a copy of the tree under $(BUILD)/mutants/ and never to the product.

MUTANT_UNITS ?=
MUTANT_JOBS  ?= $(JOBS_HALF)

# Wall-clock limit of one row's test, build included. A row past it is no
# kill and fails the run. It allows for a two-core machine under load.
MUTANT_TIMEOUT ?= 1200

# The tests that the rows run must pass on the unchanged tree first. Their
# models then fill the object cache that the mutant copies build from.
MUTANT_TESTS := $(sort $(shell cut -f 8 dv/mutants/mutants.tsv 2>/dev/null | tail -n +2))

# Rows that survive their test at this revision. Each is a known issue in
# doc/known_issues.rst until a new test kills it or a proof shows it
# equivalent.
MUTANT_KNOWN_SURVIVORS :=

# Rows that survive their test and are proved equivalent to the original RTL
# by dv/mutants/equiv/<id>.eqy or <id>.sby
MUTANT_EQUIVALENT := m03 m37 m44

.PHONY: mutants mutants-rows mutants-equiv mutants-draw

# A row builds the models of its test (TEST_MODELS_<test>, set beside each
# test) in its copy before the test runs, so that a mutant that does not build
# is told from a kill. run.py then checks that the test builds nothing more.
mutant-models-%:
	@test -n "$(strip $(TEST_MODELS_$*))" || { echo "FAIL: no TEST_MODELS_$* for the mutant rows"; exit 1; }
	@$(MAKE) --no-print-directory $(TEST_MODELS_$*)

# The rows and the equivalence proofs are independent and run in parallel
# under make -j
mutants: mutants-equiv mutants-rows

mutants-rows: $(MUTANT_TESTS)
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --timeout $(MUTANT_TIMEOUT) --work $(BUILD)/mutants \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
	  --known-survivors $(MUTANT_KNOWN_SURVIVORS) --equivalent $(MUTANT_EQUIVALENT)

mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --work $(BUILD)/mutants-equiv \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) --rows $(MUTANT_EQUIVALENT)
