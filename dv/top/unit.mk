# ============================================================================
# unit.mk
# stk_axi top-level tests
# ============================================================================

UNIT_TESTS += test-top
LONG_TESTS += test-top-long

TOP_BUILD := $(BUILD)/top
TOP_RTL   := $(shell $(FLIST) rtl/stk_axi.f)
TOP_TB    := dv/top/stk_tb_pkg.sv dv/top/stk_tb_top.sv $(COV_TOP_FILES)
TOP_INC   := $(wildcard dv/top/*.svh)
TOP_SIM   := $(TOP_BUILD)/Vstk_tb_top
TOP_SELF  := $(TOP_BUILD)/Vstk_tb_selftest

# The decoders make a large model. Its functions are split and its files
# grouped into TOP_GROUPS files that compile in parallel, with the fast path
# at -O1. The model carries the coverage points of make coverage, so each CI
# run is run once and writes the data that make coverage merges.
TOP_GROUPS ?= 8
TOP_CFLAGS := --output-split-cfuncs 2000 --output-split 20000 --output-groups $(TOP_GROUPS) \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" $(COV_VFLAGS)

# The tests wait on the two top-level builds, so each gets half the cores
TOP_BUILD_JOBS ?= $(JOBS_HALF)

# Each entry is test:seed. The binary is built with random initial values,
# and +verilator+rand+reset+2 turns them on for a run.
TOP_CI_RUNS := \
  selftest:1 smoke:1 random:1 random:2 random_hot:1 r1_busy_channel:1 \
  r2_aw_before_w:1 r3_conflict:1 r6_refresh_limit:1 r7_read_valid:1 \
  r8_partial_poison:1 r9_erasure_commit:1 r10_stream:1 erasure_errors:1 \
  timing_commit:1 reset_mid:1 init_fail:1 map_rules:1 random_init:3 \
  m1_slot_order:1 m4_b_after_admission:1 m5_rmw_then_read:1 p1_release_compare:1 \
  p2_rowhit_enqueue:1 p3_pre_rowhit:1 p4_pre_after_rda:1 qos_commit:1 \
  m2_scrub_race:1 m2_scrub_race:2 m2_scrub_race:3 m3_partial_uncorrectable:1 \
  scrub_correct:1 r5_elog:1 erasure8_refused:1 lc_isolation:1 qos_regs:1 \
  qos_entry_cap:1 lc_throttled:1 lc_row_bound:1 pwr_down:1 pwr_self:1 \
  r13_counters:1 poison_record_clean:1 random_util:1 refresh_overrun:1 reset_apb_mid:1 \
  poison_record_overflow:1 poison_record_scrub:1 v1_record_race:1 tenant_r_isolation:1 tenant_w_isolation:1 \
  reset_first_cycle:1 commit_urgent_refresh:1 commit_urgent_refresh_all_bank:1 commit_rule_edges:1 \
  commit_before_init:1 self_refresh_long_xs:1 self_refresh_long_xs_all_bank:1 \
  self_refresh_quiet_entry:1 tracker_hold:1 self_refresh_hold:1 pullin_zero_per_bank:1 \
  pullin_zero_all_bank:1 commit_while_pending:1 \
  commit_urgent_copy_window:1 map_settle:1 map_settle:2 init_start_repeat:1 init_start_repeat:2 \
  id_tenant_switch:1 id_tenant_switch:2 erasure_commit_held:1 erasure_commit_held:2 \
  window_straddle:1 window_straddle:2 \
  write_trackers_full:1 starve_cap_progress:1 starve_cap_progress:2 \
  apb_write_read:1 apb_write_read:2 apb_back_to_back:1 apb_back_to_back:2 \
  apb_counter_snapshot:1 apb_counter_snapshot:2 apb_errors:1 apb_errors:2 \
  apb_setup_value:1 apb_setup_value:2

# Runs that fail at this revision, each listed in doc/known_issues.rst
TOP_KNOWN_FAIL :=

# Runs that wait on a listed issue and run only by test-top-pending.
# poison_record needs a scrub pass over all 2^15 rows, about 8.4 million
# cycles, so it is kept out of every timed target. At a few hundred cycles
# a second it needs far more than the 1,200 s that a run may take elsewhere,
# so its runs get TOP_PENDING_TIMEOUT.
TOP_PENDING_RUNS    := poison_record:1
TOP_PENDING_TIMEOUT ?= 86400

# The tenant counters and histograms are compared with the scoreboard at the
# end of every run. TOP_COUNTER_CHECK=0 passes +no_counter_check instead, and
# each log then says so.
TOP_COUNTER_CHECK ?= 1

# Runs in parallel, each one single-threaded
TOP_JOBS ?= $(JOBS_HALF)

# The longest runs start first, so that no long run is left alone at the
# end. Only the order of starting changes, and a run not in the list that
# is run is ignored here.
TOP_FIRST := lc_isolation:1 refresh_overrun:1 qos_commit:1 r6_refresh_limit:1 \
  random_util:1 pwr_self:1 m2_scrub_race:2 p4_pre_after_rda:1 m2_scrub_race:1 \
  m2_scrub_race:3 tenant_r_isolation:1 r10_stream:1 tenant_w_isolation:1 \
  p1_release_compare:1 pullin_zero_per_bank:1 pullin_zero_all_bank:1

TOP_LONG_RUNS := $(TOP_CI_RUNS) \
  random:4 random:5 random:6 random:7 random_hot:2 random_hot:3 \
  random_util:2 random_util:3 random_util:4 random_util:5 \
  r3_conflict:2 r3_conflict:3 r3_conflict_all_bank:4 \
  r6_refresh_limit_per_bank:2 r6_refresh_limit_long:2 \
  erasure_errors:2 timing_commit:2 reset_mid:2 reset_mid:3 random_init:8 random_init:9 \
  m1_slot_order:2 m4_b_after_admission:2 m5_rmw_then_read:2 p1_release_compare:2 \
  p2_rowhit_enqueue:2 p3_pre_rowhit:2 p3_pre_rowhit:3 p3_pre_rowhit:4 p3_pre_rowhit:5 \
  p3_pre_rowhit:6 p4_pre_after_rda:2 reset_apb_mid:2 poison_record_overflow:2 \
  poison_record_scrub:2 fair_share:1 tracker_hold:2 self_refresh_hold:2 pullin_zero_per_bank:2 \
  pullin_zero_all_bank:2 commit_while_pending:2 write_trackers_full:2

.PHONY: test-top test-top-long test-top-pending

$(TOP_SIM): $(TOP_RTL) $(TOP_TB) $(TOP_INC) rtl/stk_axi.f dv/top/unit.mk dv/cov/unit.mk
	@mkdir -p $(TOP_BUILD)
	@$(VERILATOR) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) --build-jobs $(TOP_BUILD_JOBS) $(TOP_CFLAGS) \
	  -Idv/top --top-module stk_tb_top -Mdir $(TOP_BUILD)/obj -o ../Vstk_tb_top \
	  $(TOP_RTL) $(TOP_TB) > $(TOP_BUILD)/build.log 2>&1 \
	  || { tail -30 $(TOP_BUILD)/build.log; echo "FAIL: test-top (build, see $(TOP_BUILD)/build.log)"; exit 1; }

$(TOP_SELF): rtl/common/stk_pkg.sv dv/top/stk_tb_pkg.sv dv/top/stk_tb_selftest.sv $(TOP_INC)
	@mkdir -p $(TOP_BUILD)
	@$(VERILATOR) --binary --timing -O1 -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
	  -Idv/top --top-module stk_tb_selftest -Mdir $(TOP_BUILD)/self -o ../Vstk_tb_selftest \
	  rtl/common/stk_pkg.sv dv/top/stk_tb_pkg.sv dv/top/stk_tb_selftest.sv \
	  > $(TOP_BUILD)/self.log 2>&1 \
	  || { tail -30 $(TOP_BUILD)/self.log; echo "FAIL: test-top (selftest build)"; exit 1; }

TOP_RUN := TOP_KNOWN_FAIL="$(TOP_KNOWN_FAIL)" TOP_COUNTER_CHECK=$(TOP_COUNTER_CHECK) \
  TOP_JOBS=$(TOP_JOBS) TOP_COVERAGE=1 TOP_FIRST="$(TOP_FIRST)" dv/top/run_top.sh

TEST_MODELS_test-top := $(TOP_SIM) $(TOP_SELF)

test-top: $(TOP_SIM) $(TOP_SELF)
	@$(TOP_RUN) $(TOP_BUILD) $(TOP_CI_RUNS)

test-top-long: $(TOP_SIM) $(TOP_SELF)
	@$(TOP_RUN) $(TOP_BUILD) $(TOP_LONG_RUNS)

test-top-pending: $(TOP_SIM) $(TOP_SELF)
	@TOP_KNOWN_FAIL="" TOP_COUNTER_CHECK=1 TOP_JOBS=$(TOP_JOBS) TOP_COVERAGE=1 \
	  TOP_TIMEOUT=$(TOP_PENDING_TIMEOUT) dv/top/run_top.sh $(TOP_BUILD) \
	  $(TOP_PENDING_RUNS)
