# ============================================================================
# unit.mk
# stk_nat top-level tests
# ============================================================================

UNIT_TESTS += test-top-nat
LONG_TESTS += test-top-nat-long

TOP_NAT_BUILD := $(BUILD)/top_nat
TOP_NAT_RTL   := $(shell $(FLIST) rtl/stk_nat.f)
TOP_NAT_TB    := dv/top_nat/stk_nat_tb_pkg.sv dv/top_nat/stk_nat_tb_top.sv $(COV_NAT_FILES)
TOP_NAT_INC   := $(wildcard dv/top_nat/*.svh) dv/top/stk_tb_util.svh dv/top/stk_tb_rs.svh \
  dv/top/stk_tb_regs.svh dv/top/stk_tb_map.svh dv/top/stk_tb_phy.svh dv/top/stk_tb_apb.svh
TOP_NAT_SIM   := $(TOP_NAT_BUILD)/Vstk_nat_tb_top

# Same split, groups, optimization and coverage points as the stk_axi
# top-level build
TOP_NAT_CFLAGS := --output-split-cfuncs 2000 --output-split 20000 --output-groups $(TOP_GROUPS) \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $(COV_VFLAGS)

# Each entry is test:seed. random_init is random under
# +verilator+rand+reset+2. fair_share_short is the share check over 20,000
# cycles with half of the requests full writes, and the _read variants send
# reads only. lc_isolation measures the latency-class p99 rise over 3,000
# reads per phase. Every run ends with the tenant counter check.
TOP_NAT_CI_RUNS := \
  smoke:1 random:1 random:2 random_init:3 order:1 poison:1 decerr:1 reset_mid:1 \
  fair_share_short:1 fair_share_read_short:1 r13_counters:1 counters_snap:1 \
  counters_reset:1 counters_closed:1 reset_first_cycle:1 lc_isolation:1

# Runs that fail at this revision, each listed in doc/known_issues.rst
TOP_NAT_KNOWN_FAIL :=

# Runs of features not yet in the RTL. Each fails until its feature lands.
TOP_NAT_PENDING_RUNS :=

TOP_NAT_JOBS ?= $(JOBS_QUARTER)

# The longest runs start first, as for stk_axi
TOP_NAT_FIRST := lc_isolation:1 fair_share_short:1 fair_share_read_short:1 counters_snap:1 \
  reset_first_cycle:1 order:1

# fair_share measures the shares over 200,000 cycles, which takes longer
# than two minutes, and latency_limit holds its responses for 66,000 cycles.
TOP_NAT_LONG_RUNS := $(TOP_NAT_CI_RUNS) \
  random:3 random:4 random:5 random_init:8 order:2 order:3 poison:2 decerr:2 \
  reset_mid:2 reset_mid:3 fair_share:1 fair_share_read:1 r13_counters:2 counters_snap:2 \
  counters_snap:3 counters_reset:2 latency_limit:1 lc_isolation:2 lc_isolation:3

.PHONY: test-top-nat test-top-nat-long test-top-nat-pending

$(TOP_NAT_SIM): $(TOP_NAT_RTL) $(TOP_NAT_TB) $(TOP_NAT_INC) rtl/stk_nat.f dv/top_nat/unit.mk \
    dv/cov/unit.mk
	@mkdir -p $(TOP_NAT_BUILD)
	@$(VERILATOR) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) --build-jobs $(TOP_BUILD_JOBS) $(TOP_NAT_CFLAGS) \
	  -Idv/top_nat -Idv/top --top-module stk_nat_tb_top -Mdir $(TOP_NAT_BUILD)/obj \
	  -o ../Vstk_nat_tb_top $(TOP_NAT_RTL) $(TOP_NAT_TB) > $(TOP_NAT_BUILD)/build.log 2>&1 \
	  || { tail -30 $(TOP_NAT_BUILD)/build.log; echo "FAIL: test-top-nat (build, see $(TOP_NAT_BUILD)/build.log)"; exit 1; }

TOP_NAT_ENV := TOP_BENCH=stk_nat_tb_top TOP_LABEL=top_nat TOP_INIT_TXNS=500 TOP_TIMEOUT=1800 \
  TOP_COUNTER_CHECK=1 TOP_JOBS=$(TOP_NAT_JOBS) TOP_COVERAGE=1 TOP_FIRST="$(TOP_NAT_FIRST)"
TOP_NAT_RUN := $(TOP_NAT_ENV) TOP_KNOWN_FAIL="$(TOP_NAT_KNOWN_FAIL)" dv/top/run_top.sh

TEST_MODELS_test-top-nat := $(TOP_NAT_SIM)

test-top-nat: $(TOP_NAT_SIM)
	@$(TOP_NAT_RUN) $(TOP_NAT_BUILD) $(TOP_NAT_CI_RUNS)

test-top-nat-long: $(TOP_NAT_SIM)
	@$(TOP_NAT_RUN) $(TOP_NAT_BUILD) $(TOP_NAT_LONG_RUNS)

test-top-nat-pending: $(TOP_NAT_SIM)
	@test -n "$(TOP_NAT_PENDING_RUNS)" || { echo "PASS: test-top-nat-pending, no pending runs"; exit 0; }; \
	  $(TOP_NAT_ENV) TOP_KNOWN_FAIL="" dv/top/run_top.sh \
	  $(TOP_NAT_BUILD) $(TOP_NAT_PENDING_RUNS)
