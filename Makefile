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
FLIST      := syn/stk_flist.sh
export TMPDIR ?= /tmp

# ---- C++ builds --------------------------------------------------------------
# Every C++ compile of a Verilator model goes through ccache when it is
# installed. The cache sits in the build folder, so an empty HOME works, and
# paths below the tree are hashed relative to it, so the mutant copies under
# the build folder and clones at other paths hit the same objects.

ifeq ($(origin OBJCACHE),undefined)
OBJCACHE := $(if $(shell command -v ccache 2>/dev/null),ccache)
endif
export OBJCACHE
export CCACHE_DIR     ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_MAXSIZE ?= 20G

# Unit models compile every C++ file of Verilator on its own instead of in
# groups. A mutant then changes a few files, and ccache supplies the rest.
UNIT_VFLAGS := --output-groups 0

# File lists name one path a line, and a line "-f <list>" includes another
# list. Paths are relative to the repository root. Verilator, slang and
# read_slang follow -f themselves, and every other reader expands a list
# through $(FLIST).

# The shipped builds are the two controllers and the refresh-management unit,
# which is also delivered as a block of its own.
SHIPPED_BUILDS := $(patsubst rtl/%.f,%,$(filter rtl/stk_axi.f rtl/stk_nat.f rtl/stk_rfm.f,$(wildcard rtl/*.f)))

# SYNCASYNCNET: assertions sample the asynchronous reset in disable iff.
LINT_WAIVERS := -Wno-SYNCASYNCNET

# ---- Parallel jobs -------------------------------------------------------------
# Job counts follow the cores of the machine, so that CI fits on two cores
# as on eight. Each one can still be set on the command line.

CORES        := $(shell nproc 2>/dev/null || echo 2)
JOBS_ALL     := $(shell echo $$(( $(CORES) > 2 ? $(CORES) : 2 )))
JOBS_HALF    := $(shell echo $$(( $(CORES) / 2 > 2 ? $(CORES) / 2 : 2 )))
JOBS_QUARTER := $(shell echo $$(( $(CORES) / 4 > 1 ? $(CORES) / 4 : 1 )))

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
# read_slang drops writes to ref arguments without a warning, so the slang
# AST of each build is searched for them (syn/stk_ref_args.py).

lint:
	@test -n "$(SHIPPED_BUILDS)" || { echo "FAIL: no shipped build file list"; exit 1; }
	@mkdir -p $(BUILD)/lint
	@for build in $(SHIPPED_BUILDS); do \
	  echo "lint: verilator $$build"; \
	  $(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f rtl/$$build.f --top-module $$build; \
	  echo "lint: slang $$build"; \
	  $(SLANG) -q -f rtl/$$build.f --top $$build --ast-json $(BUILD)/lint/$$build.json \
	    || { echo "FAIL: lint $$build (slang)"; exit 1; }; \
	  $(PYTHON) syn/stk_ref_args.py $(BUILD)/lint/$$build.json \
	    || { echo "FAIL: lint $$build (ref arguments)"; exit 1; }; \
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

# ---- CI ------------------------------------------------------------------------
# The whole CI set in one make, so every model is built once. The two
# top-level models, their runs and the mutant rows take longest, so they
# are started first.

CI_JOBS ?= $(JOBS_ALL)

.PHONY: ci-targets
ci:
	@echo "ci: $(CORES) cores, make -j$(CI_JOBS), TOP_JOBS=$(TOP_JOBS) TOP_NAT_JOBS=$(TOP_NAT_JOBS)" \
	  "TOP_BUILD_JOBS=$(TOP_BUILD_JOBS) MUTANT_JOBS=$(MUTANT_JOBS), object cache: $(or $(OBJCACHE),none)"
	@$(MAKE) --no-print-directory -j$(CI_JOBS) ci-targets

ci-targets: $(TOP_SIM) $(TOP_NAT_SIM) mutants-rows test-top test-top-nat mutants \
    formal lint elab test coverage
	@echo "PASS: ci"

clean:
	rm -rf $(BUILD)
