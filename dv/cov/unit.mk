# ============================================================================
# unit.mk
# Line, branch and cover-point coverage of both tops
# ============================================================================

# ---- Settings ----------------------------------------------------------------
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
COV_TOP_JOBS   ?= 2
COV_NAT_JOBS   ?= 2

# Misses that stand in doc/known_issues.rst: "lines", "branches" or the
# name of a cover point. Any other miss fails the target.
COVERAGE_KNOWN_MISS ?=

# The CI lists and the known-failure runs of both tops. The self-test has
# no design in it and is left out. Known-failure runs go first because
# fair_share is the longest run of all.
COV_TOP_RUNS = $(filter-out $(TOP_CI_RUNS),$(TOP_KNOWN_FAIL)) \
  $(filter-out selftest:%,$(TOP_CI_RUNS))
COV_NAT_RUNS = $(filter-out $(TOP_NAT_CI_RUNS),$(TOP_NAT_KNOWN_FAIL)) $(TOP_NAT_CI_RUNS)

.PHONY: coverage

# ---- Target ------------------------------------------------------------------
# Each top is built by its own rule in a make of its own, with the coverage
# flags added to its Verilator options and the cover points to its sources.

coverage:
	@for tool in $(VERILATOR) verilator_coverage $(PYTHON); do \
	  command -v $$tool > /dev/null || { echo "FAIL: coverage, $$tool not found"; exit 1; }; \
	done
	@for list in stk_axi stk_nat; do \
	  test -f $(COV_RTL_ROOT)/rtl/$$list.f || { echo "FAIL: coverage, no $(COV_RTL_ROOT)/rtl/$$list.f"; exit 1; }; \
	done
	@mkdir -p $(COV_BUILD)
	@echo "coverage: building both tops into $(COV_BUILD)"
	@top_rtl="$$(sed 's|^|$(COV_RTL_ROOT)/|' $(COV_RTL_ROOT)/rtl/stk_axi.f | tr '\n' ' ')"; \
	  nat_rtl="$$(sed 's|^|$(COV_RTL_ROOT)/|' $(COV_RTL_ROOT)/rtl/stk_nat.f | tr '\n' ' ')"; \
	  $(MAKE) --no-print-directory BUILD=$(COV_BUILD) TOP_RTL="$$top_rtl" \
	    'TOP_TB=$(TOP_TB) $(COV_TOP_FILES)' 'TOP_INC=$(TOP_INC) dv/cov/unit.mk' \
	    'TOP_CFLAGS=$(TOP_CFLAGS) $(COV_VFLAGS)' $(COV_BUILD)/top/Vstk_tb_top & \
	  top_pid=$$!; \
	  $(MAKE) --no-print-directory BUILD=$(COV_BUILD) TOP_NAT_RTL="$$nat_rtl" \
	    'TOP_NAT_TB=$(TOP_NAT_TB) $(COV_NAT_FILES)' 'TOP_NAT_INC=$(TOP_NAT_INC) dv/cov/unit.mk' \
	    'TOP_NAT_CFLAGS=$(TOP_NAT_CFLAGS) $(COV_VFLAGS)' $(COV_BUILD)/top_nat/Vstk_nat_tb_top & \
	  nat_pid=$$!; \
	  status=0; \
	  wait $$top_pid || status=1; \
	  wait $$nat_pid || status=1; \
	  test $$status = 0 || { echo "FAIL: coverage (build)"; exit 1; }
	@rm -f $(COV_BUILD)/top/*.dat $(COV_BUILD)/top_nat/*.dat $(COV_BUILD)/merged.dat
	@echo "coverage: running $(words $(COV_TOP_RUNS)) stk_axi and $(words $(COV_NAT_RUNS)) stk_nat runs"
	@TOP_COVERAGE=1 TOP_KNOWN_FAIL="$(TOP_KNOWN_FAIL)" TOP_COUNTER_CHECK=$(TOP_COUNTER_CHECK) \
	  TOP_JOBS=$(COV_TOP_JOBS) dv/top/run_top.sh $(COV_BUILD)/top $(COV_TOP_RUNS) \
	  > $(COV_BUILD)/top_runs.log 2>&1 & \
	  top_pid=$$!; \
	  $(TOP_NAT_ENV) TOP_JOBS=$(COV_NAT_JOBS) TOP_COVERAGE=1 TOP_KNOWN_FAIL="$(TOP_NAT_KNOWN_FAIL)" \
	  dv/top/run_top.sh $(COV_BUILD)/top_nat $(COV_NAT_RUNS) > $(COV_BUILD)/nat_runs.log 2>&1 & \
	  nat_pid=$$!; \
	  status=0; \
	  wait $$top_pid || status=1; \
	  wait $$nat_pid || status=1; \
	  grep -E "^(PASS|XFAIL|FAIL|NOTE)" $(COV_BUILD)/top_runs.log $(COV_BUILD)/nat_runs.log \
	    | sed 's|^$(COV_BUILD)/||'; \
	  test $$status = 0 || { echo "FAIL: coverage (a run failed, see $(COV_BUILD)/*_runs.log)"; exit 1; }
	@missing=""; \
	  for run in $(COV_TOP_RUNS); do \
	    test -s $(COV_BUILD)/top/$${run%%:*}.$${run##*:}.dat || missing="$$missing top:$$run"; \
	  done; \
	  for run in $(COV_NAT_RUNS); do \
	    test -s $(COV_BUILD)/top_nat/$${run%%:*}.$${run##*:}.dat || missing="$$missing top_nat:$$run"; \
	  done; \
	  test -z "$$missing" || { echo "FAIL: coverage, no coverage data from$$missing"; exit 1; }
	@verilator_coverage --write $(COV_BUILD)/merged.dat \
	  $(COV_BUILD)/top/*.dat $(COV_BUILD)/top_nat/*.dat > $(COV_BUILD)/merge.log 2>&1 \
	  || { cat $(COV_BUILD)/merge.log; echo "FAIL: coverage (merge)"; exit 1; }
	@$(PYTHON) $(COV_REPORT) --data $(COV_BUILD)/merged.dat --rtl-root $(COV_RTL_ROOT) \
	  --exclusions $(COV_EXCLUSIONS) --min $(COV_MIN) --known-miss "$(COVERAGE_KNOWN_MISS)" \
	  --output $(COV_BUILD)/coverage.txt
