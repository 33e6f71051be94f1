# ============================================================================
# unit.mk
# Scheduler unit test and formal targets
# ============================================================================

SCHED_BUILD := $(BUILD)/sched
SCHED_RTL   := rtl/common/stk_pkg.sv $(shell cat rtl/sched/stk_sched.f)
SCHED_TB    := dv/sched/stk_sched_tb_if.sv dv/sched/stk_sched_tb_pkg.sv dv/sched/tb_sched.sv
SCHED_SEED  ?= 1

UNIT_TESTS     += test-sched
FORMAL_TARGETS += formal-sched

.PHONY: test-sched formal-sched formal-sched-live

# ---- Unit testbench ----------------------------------------------------------

$(SCHED_BUILD)/Vtb_sched: $(SCHED_RTL) $(SCHED_TB) rtl/sched/stk_sched.f dv/sched/unit.mk
	@mkdir -p $(SCHED_BUILD)
	$(VERILATOR) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	  --build-jobs 2 -Wno-SYNCASYNCNET --top-module tb_sched \
	  -Mdir $(SCHED_BUILD)/obj -o ../Vtb_sched $(SCHED_RTL) $(SCHED_TB) > $(SCHED_BUILD)/build.log 2>&1 \
	  || { tail -40 $(SCHED_BUILD)/build.log; echo "FAIL: test-sched (build)"; exit 1; }

test-sched: $(SCHED_BUILD)/Vtb_sched
	@$(SCHED_BUILD)/Vtb_sched +seed=$(SCHED_SEED) +verilator+seed+$(SCHED_SEED) \
	  +verilator+rand+reset+2 | tee $(SCHED_BUILD)/test.log
	@grep -q '^PASS: test-sched' $(SCHED_BUILD)/test.log || { echo "FAIL: test-sched"; exit 1; }

# ---- Formal ------------------------------------------------------------------

# The bounded-wait task (live) has not been decided within 30 minutes, so it
# runs only by its own target, outside make formal, and is a known issue.
SCHED_FORMAL_TASKS ?= prove cover

formal-sched-live:
	@$(MAKE) --no-print-directory formal-sched SCHED_FORMAL_TASKS=live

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
