# ============================================================================
# mutants.mk
# Deliberate one-line RTL faults run against their tests
# ============================================================================

# The rows of dv/mutants/mutants.tsv are deliberate test bugs. Each is applied
# to a copy of the tree under $(BUILD)/mutants/ and never to the product.

MUTANT_UNITS ?=
MUTANT_JOBS  ?= 4

# Rows that survive their test at this revision. Each is a known issue in
# doc/known_issues.rst until a new test kills it or a proof shows it
# equivalent.
MUTANT_KNOWN_SURVIVORS :=

# Rows that survive their test and are proved equivalent to the original RTL
# by dv/mutants/equiv/<id>.eqy or <id>.sby
MUTANT_EQUIVALENT := m03 m37 m44

.PHONY: mutants mutants-equiv mutants-draw

mutants: mutants-equiv
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) --work $(BUILD)/mutants \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) \
	  --known-survivors $(MUTANT_KNOWN_SURVIVORS) --equivalent $(MUTANT_EQUIVALENT)

mutants-equiv:
	$(PYTHON) dv/mutants/equiv.py --work $(BUILD)/mutants-equiv \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) --rows $(MUTANT_EQUIVALENT)
