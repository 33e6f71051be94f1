# ============================================================================
# mutants.mk
# Deliberate one-line RTL faults run against their tests
# ============================================================================

# The rows of dv/mutants/mutants.tsv are deliberate test bugs. Each is applied
# to a copy of the tree under build/mutants/ and never to the product.

MUTANT_UNITS ?=
MUTANT_JOBS  ?= 4

.PHONY: mutants mutants-draw

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS) $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS))
