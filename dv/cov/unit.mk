# ============================================================================
# unit.mk
# Line, branch and cover-point coverage of both tops and stk_rfm
# ============================================================================

# ---- Settings ----------------------------------------------------------------
# The refresh-management unit is a block of its own, measured by the runs of
# make test-rfm, whose model carries the line and branch points as well.
# COV_RTL_ROOT is the folder that holds the rtl/ tree to measure, the working
# tree by default. The testbenches always come from the working tree.

COV_BUILD      := $(BUILD)/cov
COV_RTL_ROOT   ?= .
COV_VFLAGS     := --coverage-line --coverage-user
COV_EXCLUSIONS := dv/cov/exclusions.txt
COV_REPORT     := dv/cov/cov_report.py
COV_CORE_FILES := $(filter-out %_resp.sv,$(wildcard dv/cov/stk_cov_*.sv))
COV_TOP_FILES  := $(COV_CORE_FILES) dv/cov/stk_cov_axi_resp.sv dv/cov/stk_cov_keep.cpp
COV_NAT_FILES  := $(COV_CORE_FILES) dv/cov/stk_cov_nat_resp.sv dv/cov/stk_cov_keep.cpp
COV_MIN        := 90

# Misses that stand in doc/known_issues.rst: "lines", "branches" or the
# name of a cover point. Any other miss fails the target.
COVERAGE_KNOWN_MISS ?=

# The CI lists and the known-failure runs of both tops. The self-test has
# no design in it and is left out. Known-failure runs that are not in a CI
# list are run by this target itself.
COV_TOP_EXTRA = $(filter-out $(TOP_CI_RUNS),$(TOP_KNOWN_FAIL))
COV_NAT_EXTRA = $(filter-out $(TOP_NAT_CI_RUNS),$(TOP_NAT_KNOWN_FAIL))
COV_TOP_RUNS  = $(COV_TOP_EXTRA) $(filter-out selftest:%,$(TOP_CI_RUNS))
COV_NAT_RUNS  = $(COV_NAT_EXTRA) $(TOP_NAT_CI_RUNS)

# The top-level models carry the coverage points, and make test-top and
# make test-top-nat write the data of every run. With the working tree
# measured, this target takes their data. With another COV_RTL_ROOT, both
# tops are built and run again under BUILD/cov.
ifeq ($(COV_RTL_ROOT),.)
COV_TOP_DIR = $(TOP_BUILD)
COV_NAT_DIR = $(TOP_NAT_BUILD)
COV_RFM_DIR = $(RFM_BUILD)
else
COV_TOP_DIR = $(COV_BUILD)/top
COV_NAT_DIR = $(COV_BUILD)/top_nat
COV_RFM_DIR = $(COV_BUILD)/rfm
endif

.PHONY: coverage coverage-tools coverage-data

# ---- Target ------------------------------------------------------------------

coverage-tools:
	@for tool in $(VERILATOR) verilator_coverage $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "FAIL: coverage, $$tool not found"; exit 1; }; \
	done
	@for list in stk_axi stk_nat stk_rfm; do \
	  test -f $(COV_RTL_ROOT)/rtl/$$list.f || { echo "FAIL: coverage, no $(COV_RTL_ROOT)/rtl/$$list.f"; exit 1; }; \
	done

# Runs of both tops with their data, in the build folder of each top
coverage-data: test-top test-top-nat test-rfm
	@test -z "$(strip $(COV_TOP_EXTRA))" || $(TOP_RUN) $(TOP_BUILD) $(COV_TOP_EXTRA)
	@test -z "$(strip $(COV_NAT_EXTRA))" || $(TOP_NAT_RUN) $(TOP_NAT_BUILD) $(COV_NAT_EXTRA)

ifeq ($(COV_RTL_ROOT),.)
coverage: coverage-tools coverage-data
else
coverage: coverage-tools
	@mkdir -p $(COV_BUILD)
	@echo "coverage: building and running both tops from $(COV_RTL_ROOT) in $(COV_BUILD)"
	@top_rtl="$$($(FLIST) -r $(COV_RTL_ROOT) rtl/stk_axi.f | tr '\n' ' ')"; \
	  nat_rtl="$$($(FLIST) -r $(COV_RTL_ROOT) rtl/stk_nat.f | tr '\n' ' ')"; \
	  rfm_rtl="$$($(FLIST) -r $(COV_RTL_ROOT) rtl/stk_rfm.f | tr '\n' ' ')"; \
	  $(MAKE) --no-print-directory BUILD=$(COV_BUILD) COV_RTL_ROOT=. TOP_RTL="$$top_rtl" \
	    TOP_NAT_RTL="$$nat_rtl" RFM_RTL="$$rfm_rtl" coverage-data
endif
	@mkdir -p $(COV_BUILD)
	@rm -f $(COV_BUILD)/merged.dat
	@echo "coverage: merging $(words $(COV_TOP_RUNS)) stk_axi, $(words $(COV_NAT_RUNS)) stk_nat and $(words $(RFM_SEEDS)) stk_rfm runs"
	@missing=""; data=""; \
	  for run in $(COV_TOP_RUNS); do \
	    file=$(COV_TOP_DIR)/$${run%%:*}.$${run##*:}.dat; \
	    test -s $$file -a $$file -nt $(COV_TOP_DIR)/Vstk_tb_top || missing="$$missing top:$$run"; \
	    data="$$data $$file"; \
	  done; \
	  for run in $(COV_NAT_RUNS); do \
	    file=$(COV_NAT_DIR)/$${run%%:*}.$${run##*:}.dat; \
	    test -s $$file -a $$file -nt $(COV_NAT_DIR)/Vstk_nat_tb_top || missing="$$missing top_nat:$$run"; \
	    data="$$data $$file"; \
	  done; \
	  for seed in $(RFM_SEEDS); do \
	    file=$(COV_RFM_DIR)/run.$$seed.dat; \
	    test -s $$file -a $$file -nt $(COV_RFM_DIR)/obj/Vtb_rfm || missing="$$missing rfm:$$seed"; \
	    data="$$data $$file"; \
	  done; \
	  test -z "$$missing" || { echo "FAIL: coverage, no current coverage data from$$missing"; exit 1; }; \
	  verilator_coverage --write $(COV_BUILD)/merged.dat $$data > $(COV_BUILD)/merge.log 2>&1 \
	  || { cat $(COV_BUILD)/merge.log; echo "FAIL: coverage (merge)"; exit 1; }
	@$(PYTHON) $(COV_REPORT) --data $(COV_BUILD)/merged.dat --rtl-root $(COV_RTL_ROOT) \
	  --exclusions $(COV_EXCLUSIONS) --min $(COV_MIN) --known-miss "$(COVERAGE_KNOWN_MISS)" \
	  --output $(COV_BUILD)/coverage.txt
