# ============================================================================
# unit.mk
# Scrub, error-log and poison-record tests
# ============================================================================

UNIT_TESTS += test-scrub

SCRUB_BUILD := $(BUILD)/scrub_unit
SCRUB_RTL   := rtl/common/stk_pkg.sv rtl/common/stk_fifo.sv rtl/common/stk_find_first.sv \
               rtl/common/stk_rr_arb.sv rtl/chan/stk_poison_rec.sv rtl/scrub/stk_elog_queue.sv \
               rtl/scrub/stk_elog_arb.sv rtl/scrub/stk_elog.sv rtl/scrub/stk_scrub.sv
SCRUB_TB    := dv/scrub/tb_elog.sv dv/scrub/tb_poison_rec.sv dv/scrub/tb_walk.sv \
               dv/scrub/tb_scrub_top.sv
SCRUB_SIM   := $(SCRUB_BUILD)/Vtb_scrub_top

# Each entry is test:seed
SCRUB_RUNS := elog:1 elog:2 record:1 record:2 walk:1 walk:2 complete:1

.PHONY: test-scrub

$(SCRUB_SIM): $(SCRUB_RTL) $(SCRUB_TB) dv/scrub/unit.mk
	@mkdir -p $(SCRUB_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) \
	  --build-jobs 2 --top-module tb_scrub_top -Mdir $(SCRUB_BUILD)/obj -o ../Vtb_scrub_top \
	  $(SCRUB_RTL) $(SCRUB_TB) > $(SCRUB_BUILD)/build.log 2>&1 \
	  || { tail -30 $(SCRUB_BUILD)/build.log; echo "FAIL: test-scrub (build, see $(SCRUB_BUILD)/build.log)"; exit 1; }

TEST_MODELS_test-scrub := $(SCRUB_SIM)

test-scrub: $(SCRUB_SIM)
	@failed=0; \
	for run in $(SCRUB_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; \
	  log=$(SCRUB_BUILD)/$$test.$$seed.log; \
	  if $(SCRUB_SIM) +test=$$test +seed=$$seed > $$log 2>&1 && grep -q "^PASS " $$log; then \
	    echo "PASS: test-scrub $$test seed $$seed"; \
	  else \
	    grep -m 12 -e "ERROR" -e "Error" -e "FAIL" $$log || true; \
	    echo "FAIL: test-scrub $$test seed $$seed (see $$log)"; failed=1; \
	  fi; \
	done; \
	test $$failed -eq 0 && echo "PASS: test-scrub"
