# ============================================================================
# mutants.mk
# Deliberate one-line RTL faults run against their tests
# ============================================================================

# The rows of dv/mutants/mutants.tsv are deliberate test bugs. Each is applied
# to a copy of the tree under build/mutants/ and never to the product.

MUTANT_UNITS ?=
MUTANT_JOBS  ?= 4

# Rows that survive their test at this revision. Each is a known issue in
# doc/known_issues.rst until a new test kills it or eqy proves it equivalent.
MUTANT_KNOWN_SURVIVORS := m03 m11 m33 m37 m44

.PHONY: mutants mutants-draw

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
	  --known-survivors $(MUTANT_KNOWN_SURVIVORS)
