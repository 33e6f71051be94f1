# ============================================================================
# unit.mk
# stk_rfm unit test with its reference and stack models
# ============================================================================

UNIT_TESTS += test-rfm
LONG_TESTS += test-rfm-long

RFM_BUILD := $(BUILD)/rfm
RFM_RTL   ?= $(shell $(FLIST) rtl/stk_rfm.f 2>/dev/null)
RFM_TB    := dv/rfm/tb_rfm_if.sv \
             dv/rfm/tb_rfm_pkg.sv \
             dv/rfm/tb_rfm.sv
RFM_INC   := dv/rfm/tb_rfm_model.svh \
             dv/rfm/tb_rfm_stack.svh \
             dv/rfm/tb_rfm_standin.svh \
             dv/rfm/tb_rfm_env.svh \
             dv/rfm/tb_rfm_tests.svh
RFM_BIN   := $(RFM_BUILD)/obj/Vtb_rfm
RFM_SEEDS ?= 1
RFM_LONG_SEEDS ?= 2 3 4

# Checks that fail at this revision, each a phase or <phase>:<output>. The
# testbench reports them as XFAIL, and fails if a listed phase passes.
RFM_KNOWN_FAIL :=

# Assertions of the RTL that fail at this revision. A failing assertion
# does not stop the run (+verilator+error+limit), and the run fails on any
# assertion outside this list, and on a listed one that no longer fails.
RFM_KNOWN_ASSERT :=

# One run: the testbench's PASS line, then the RTL assertions of its log.
# Only scopes inside the unit count, because the testbench's own final
# $fatal reports itself as an assertion of tb_rfm.
RFM_RUN = $(RFM_BIN) +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +verilator+error+limit+1000000000 +known_fail=$(RFM_KNOWN_FAIL)
RFM_CHECK = \
	  grep "^phase .*:\|^FAIL\|^PASS\|^RAA_COUNT\|^tenant_counts\|^  \|^stack" $$log | grep -v ": start at" || true; \
	  fired=$$(grep -o "Assertion failed in [^:]*" $$log | grep "tb_rfm\.u_dut\." | sed 's/.*\.//' | sort | uniq -c | sed 's/^ *//' || true); \
	  status=0; \
	  for name in $$(echo "$$fired" | awk '{print $$2}'); do \
	    count=$$(echo "$$fired" | awk -v n=$$name '$$2 == n {print $$1}'); \
	    if echo " $(RFM_KNOWN_ASSERT) " | grep -q " $$name "; then \
	      echo "XFAIL: RTL assertion $$name failed $$count times"; \
	    else echo "FAIL: RTL assertion $$name failed $$count times"; status=1; fi; \
	  done; \
	  for name in $(RFM_KNOWN_ASSERT); do \
	    echo "$$fired" | awk '{print $$2}' | grep -qx "$$name" \
	      || { echo "FAIL: known RTL assertion failure $$name did not fail (XPASS)"; status=1; }; \
	  done; \
	  grep -q "^PASS: test-rfm" $$log && [ $$status -eq 0 ]

.PHONY: test-rfm test-rfm-long

$(RFM_BIN): $(RFM_RTL) $(RFM_TB) $(RFM_INC) rtl/stk_rfm.f dv/rfm/unit.mk
	@mkdir -p $(RFM_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 \
	  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) \
	  --x-assign unique --x-initial unique -CFLAGS -O1 -Idv/rfm $(COV_VFLAGS) \
	  -Mdir $(RFM_BUILD)/obj --top-module tb_rfm \
	  $(RFM_RTL) $(RFM_TB) > $(RFM_BUILD)/build.log 2>&1 \
	  || { tail -40 $(RFM_BUILD)/build.log; echo "FAIL: test-rfm build"; exit 1; }

TEST_MODELS_test-rfm := $(RFM_BIN)

test-rfm: $(RFM_BIN)
	@for seed in $(RFM_SEEDS); do \
	  log=$(RFM_BUILD)/run.$$seed.log; \
	  rm -f $(RFM_BUILD)/run.$$seed.dat; \
	  $(RFM_RUN) +verilator+coverage+file+$(RFM_BUILD)/run.$$seed.dat > $$log 2>&1 || true; \
	  $(RFM_CHECK) || { echo "FAIL: test-rfm (seed $$seed, see $$log)"; exit 1; }; \
	done
	@echo "PASS: test-rfm"

test-rfm-long: $(RFM_BIN)
	@for seed in $(RFM_LONG_SEEDS); do \
	  log=$(RFM_BUILD)/long.$$seed.log; \
	  $(RFM_RUN) +long +verilator+coverage+file+$(RFM_BUILD)/long.$$seed.dat > $$log 2>&1 || true; \
	  $(RFM_CHECK) || { echo "FAIL: test-rfm-long (seed $$seed, see $$log)"; exit 1; }; \
	done
	@echo "PASS: test-rfm-long"
