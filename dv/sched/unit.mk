# ============================================================================
# unit.mk
# Scheduler unit test and formal targets
# ============================================================================

SCHED_BUILD := $(BUILD)/sched
SCHED_RTL   := rtl/common/stk_pkg.sv $(shell $(FLIST) rtl/sched/stk_sched.f)
SCHED_TB    := dv/sched/stk_sched_tb_if.sv dv/sched/stk_sched_tb_pkg.sv dv/sched/tb_sched.sv
SCHED_SEED  ?= 1

# The runs take seconds, so the C++ is built at -O1, with the init code at
# -O0. Each scheduler mutant row builds these models again.
SCHED_CFLAGS := -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0"

UNIT_TESTS     += test-sched
FORMAL_TARGETS += formal-sched

.PHONY: test-sched test-sched-live formal-sched formal-sched-live

# ---- Unit testbench ----------------------------------------------------------

$(SCHED_BUILD)/Vtb_sched: $(SCHED_RTL) $(SCHED_TB) rtl/sched/stk_sched.f dv/sched/unit.mk
	@mkdir -p $(SCHED_BUILD)
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	  --build-jobs 2 $(SCHED_CFLAGS) -Wno-SYNCASYNCNET --top-module tb_sched \
	  -Mdir $(SCHED_BUILD)/obj -o ../Vtb_sched $(SCHED_RTL) $(SCHED_TB) > $(SCHED_BUILD)/build.log 2>&1 \
	  || { tail -40 $(SCHED_BUILD)/build.log; echo "FAIL: test-sched (build)"; exit 1; }

test-sched: $(SCHED_BUILD)/Vtb_sched
	@$(SCHED_BUILD)/Vtb_sched +seed=$(SCHED_SEED) +verilator+seed+$(SCHED_SEED) \
	  +verilator+rand+reset+2 | tee $(SCHED_BUILD)/test.log
	@grep -q '^PASS: test-sched' $(SCHED_BUILD)/test.log || { echo "FAIL: test-sched"; exit 1; }

# ---- Formal ------------------------------------------------------------------

# The bounded wait is proved without a depth bound by k-induction (live_k),
# with its reachability check (live_cover). The same properties by abc pdr
# (live) have not been decided within 45 minutes, so they run only by their
# own target. The properties also run in simulation by test-sched-live.
SCHED_FORMAL_TASKS ?= prove cover live_k live_cover
SCHED_LIVE_TASKS   ?= live

formal-sched-live:
	@$(MAKE) --no-print-directory formal-sched SCHED_FORMAL_TASKS="$(SCHED_LIVE_TASKS)"

formal-sched:
	@mkdir -p $(SCHED_BUILD)/formal
	@for task in $(SCHED_FORMAL_TASKS); do \
	  status=0; \
	  sby -f -d $(SCHED_BUILD)/formal/$$task dv/sched/stk_sched.sby $$task \
	    > $(SCHED_BUILD)/formal/$$task.log 2>&1 || status=$$?; \
	  tail -3 $(SCHED_BUILD)/formal/$$task.log; \
	  grep -q 'DONE (PASS' $(SCHED_BUILD)/formal/$$task.log && [ $$status -eq 0 ] \
	    || { echo "FAIL: formal-sched $$task"; exit 1; }; \
	done
	@echo "PASS: formal-sched"

# ---- Bounded-wait harness in simulation ----------------------------------------
# The assertions of stk_sched_live_fv under random legal stimulus at two
# entries (the proof's size) and at three, each with one old-data slot, and
# the directed old-data slot case.

SCHED_LIVE_FV     := dv/formal/stk_fv_pkg.sv dv/formal/stk_fv_env.sv dv/sched/formal/stk_sched_live_fv.sv
SCHED_LIVE_ENV    := dv/sched/formal/stk_sched_live_tb_env.svh
SCHED_LIVE_DEPTHS := 2 3
SCHED_LIVE_SEEDS  := 1 2 3
SCHED_LIVE_VFLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
  --build-jobs 2 $(SCHED_CFLAGS) -Wno-SYNCASYNCNET +incdir+dv/sched/formal

$(SCHED_BUILD)/live%/Vtb_sched_live: $(SCHED_RTL) $(SCHED_LIVE_FV) $(SCHED_LIVE_ENV) \
    dv/sched/formal/tb_sched_live.sv rtl/sched/stk_sched.f dv/sched/unit.mk
	@mkdir -p $(SCHED_BUILD)/live$*
	$(VERILATOR) $(UNIT_VFLAGS) $(SCHED_LIVE_VFLAGS) --top-module tb_sched_live -GQUEUE_DEPTH=$* -GRMW_SLOTS=1 \
	  -GRSP_CREDITS=1 -Mdir $(SCHED_BUILD)/live$*/obj -o ../Vtb_sched_live $(SCHED_RTL) \
	  $(SCHED_LIVE_FV) dv/sched/formal/tb_sched_live.sv > $(SCHED_BUILD)/live$*/build.log 2>&1 \
	  || { tail -40 $(SCHED_BUILD)/live$*/build.log; echo "FAIL: test-sched-live (build)"; exit 1; }

$(SCHED_BUILD)/livelock/Vtb_sched_slot_livelock: $(SCHED_RTL) $(SCHED_LIVE_FV) $(SCHED_LIVE_ENV) \
    dv/sched/formal/tb_sched_slot_livelock.sv rtl/sched/stk_sched.f dv/sched/unit.mk
	@mkdir -p $(SCHED_BUILD)/livelock
	$(VERILATOR) $(UNIT_VFLAGS) $(SCHED_LIVE_VFLAGS) --top-module tb_sched_slot_livelock \
	  -Mdir $(SCHED_BUILD)/livelock/obj -o ../Vtb_sched_slot_livelock $(SCHED_RTL) \
	  $(SCHED_LIVE_FV) dv/sched/formal/tb_sched_slot_livelock.sv \
	  > $(SCHED_BUILD)/livelock/build.log 2>&1 \
	  || { tail -40 $(SCHED_BUILD)/livelock/build.log; echo "FAIL: test-sched-live (build)"; exit 1; }

$(SCHED_BUILD)/resv/Vtb_sched_resv_service: $(SCHED_RTL) $(SCHED_LIVE_FV) $(SCHED_LIVE_ENV) \
    dv/sched/formal/tb_sched_resv_service.sv rtl/sched/stk_sched.f dv/sched/unit.mk
	@mkdir -p $(SCHED_BUILD)/resv
	$(VERILATOR) $(UNIT_VFLAGS) $(SCHED_LIVE_VFLAGS) --top-module tb_sched_resv_service \
	  -Mdir $(SCHED_BUILD)/resv/obj -o ../Vtb_sched_resv_service $(SCHED_RTL) \
	  $(SCHED_LIVE_FV) dv/sched/formal/tb_sched_resv_service.sv \
	  > $(SCHED_BUILD)/resv/build.log 2>&1 \
	  || { tail -40 $(SCHED_BUILD)/resv/build.log; echo "FAIL: test-sched-live (build)"; exit 1; }

test-sched-live: $(foreach depth,$(SCHED_LIVE_DEPTHS),$(SCHED_BUILD)/live$(depth)/Vtb_sched_live) \
    $(SCHED_BUILD)/livelock/Vtb_sched_slot_livelock $(SCHED_BUILD)/resv/Vtb_sched_resv_service
	@$(SCHED_BUILD)/livelock/Vtb_sched_slot_livelock > $(SCHED_BUILD)/livelock/test.log 2>&1; \
	  grep '^PASS\|^FAIL\|Error' $(SCHED_BUILD)/livelock/test.log | head -3
	@grep -q '^PASS: tb_sched_slot_livelock' $(SCHED_BUILD)/livelock/test.log \
	  || { echo "FAIL: test-sched-live (slot livelock)"; exit 1; }
	@$(SCHED_BUILD)/resv/Vtb_sched_resv_service > $(SCHED_BUILD)/resv/test.log 2>&1; \
	  grep '^PASS\|^FAIL\|Error' $(SCHED_BUILD)/resv/test.log | head -3
	@grep -q '^PASS: tb_sched_resv_service' $(SCHED_BUILD)/resv/test.log \
	  || { echo "FAIL: test-sched-live (reservation service)"; exit 1; }
	@for depth in $(SCHED_LIVE_DEPTHS); do \
	  for seed in $(SCHED_LIVE_SEEDS); do \
	    log=$(SCHED_BUILD)/live$$depth/test.$$seed.log; \
	    $(SCHED_BUILD)/live$$depth/Vtb_sched_live +seed=$$seed +cycles=50000 > $$log 2>&1; \
	    grep '^tb_sched_live\|^FAIL\|Error' $$log | head -3; \
	    grep -q '^PASS: tb_sched_live' $$log \
	      || { echo "FAIL: test-sched-live (depth $$depth, seed $$seed)"; exit 1; }; \
	  done; \
	done
	@echo "PASS: test-sched-live"

test-sched: test-sched-live

TEST_MODELS_test-sched := $(SCHED_BUILD)/Vtb_sched \
  $(foreach depth,$(SCHED_LIVE_DEPTHS),$(SCHED_BUILD)/live$(depth)/Vtb_sched_live) \
  $(SCHED_BUILD)/livelock/Vtb_sched_slot_livelock $(SCHED_BUILD)/resv/Vtb_sched_resv_service
