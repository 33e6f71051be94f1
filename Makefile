# ============================================================================
# Makefile
# Lint, elaboration, test, model and synthesis targets
# ============================================================================

SHELL      := /bin/bash
.SHELLFLAGS := -eo pipefail -c
VERILATOR  ?= verilator
YOSYS      ?= yosys
SLANG      ?= slang
PYTHON     ?= python3
BUILD      := build
export TMPDIR ?= /tmp

SHIPPED_BUILDS := $(patsubst rtl/%.f,%,$(filter rtl/stk_axi.f rtl/stk_nat.f,$(wildcard rtl/*.f)))

# SYNCASYNCNET: assertions sample the asynchronous reset in disable iff.
LINT_WAIVERS := -Wno-SYNCASYNCNET

UNIT_TESTS     :=
LONG_TESTS     :=
FORMAL_TARGETS :=

.PHONY: all lint elab test test-long formal ci clean
all: lint elab test

include $(sort $(wildcard dv/*/unit.mk))
-include dv/model/model.mk
-include syn/syn.mk
-include syn/pnr.mk
-include dv/mutants/mutants.mk

# ---- Lint ------------------------------------------------------------------

lint:
	@test -n "$(SHIPPED_BUILDS)" || { echo "FAIL: no shipped build file list"; exit 1; }
	@for build in $(SHIPPED_BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$build.f --top-module $$build; \
	  echo "lint: slang $$build"; \
	  $(SLANG) -q -f rtl/$$build.f --top $$build; \
	done
	@echo "PASS: lint"

# ---- Elaboration -----------------------------------------------------------

elab:
	@test -n "$(SHIPPED_BUILDS)" || { echo "FAIL: no shipped build file list"; exit 1; }
	@mkdir -p $(BUILD)/elab
	@for build in $(SHIPPED_BUILDS); do \
	  echo "elab: yosys $$build"; \
	  $(YOSYS) -q -l $(BUILD)/elab/$$build.log -p " \
	    read_slang -f rtl/$$build.f --top $$build; \
	    hierarchy -check -top $$build; \
	    proc; \
	    select -assert-none a:init; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    flatten; \
	    opt_clean; \
	    check -assert" > /dev/null || { echo "FAIL: elab $$build (see $(BUILD)/elab/$$build.log)"; exit 1; }; \
	done
	@echo "PASS: elab"

# ---- Tests -----------------------------------------------------------------

test: $(UNIT_TESTS)
	@echo "PASS: test ($(words $(UNIT_TESTS)) targets: $(UNIT_TESTS))"

test-long: $(LONG_TESTS)

formal: $(FORMAL_TARGETS)
	@test -n "$(FORMAL_TARGETS)" || { echo "FAIL: no formal targets"; exit 1; }
	@echo "PASS: formal"

ci: lint elab test

clean:
	rm -rf $(BUILD)
