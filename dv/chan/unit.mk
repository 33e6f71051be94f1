# ============================================================================
# unit.mk
# Channel data path tests
# ============================================================================

UNIT_TESTS += test-chan

CHAN_BUILD := $(BUILD)/chan
CHAN_RTL   := $(shell grep -v -e stk_rst_sync -e /amap/ -e /port/ -e /regs/ -e /qos/ \
                -e /init/ -e /core/stk_core -e /top/ rtl/stk_axi.f 2>/dev/null)
CHAN_TB    := dv/chan/tb_chan_rsp.sv dv/chan/tb_rmw.sv dv/chan/tb_chan.sv dv/chan/tb_xbar.sv \
              dv/chan/tb_chan_top.sv
CHAN_SIM   := $(CHAN_BUILD)/Vtb_chan_top

# Each entry is test:seed
CHAN_RUNS := rsp:1 rsp:2 rmw:1 rmw:2 chan:1 chan:2 xbar:1 xbar_nat:1

.PHONY: test-chan

# The slow (init) code is compiled without optimization to save build time
$(CHAN_SIM): $(CHAN_RTL) $(CHAN_TB) rtl/stk_axi.f dv/chan/unit.mk
	@mkdir -p $(CHAN_BUILD)
	@test -n "$(CHAN_RTL)" || { echo "FAIL: test-chan (no rtl/stk_axi.f)"; exit 1; }
	@$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) \
	  --build-jobs 2 -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O0" \
	  --top-module tb_chan_top -Mdir $(CHAN_BUILD)/obj -o ../Vtb_chan_top \
	  $(CHAN_RTL) $(CHAN_TB) > $(CHAN_BUILD)/build.log 2>&1 \
	  || { tail -30 $(CHAN_BUILD)/build.log; echo "FAIL: test-chan (build, see $(CHAN_BUILD)/build.log)"; exit 1; }

test-chan: $(CHAN_SIM)
	@failed=0; \
	for run in $(CHAN_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; \
	  log=$(CHAN_BUILD)/$$test.$$seed.log; \
	  if $(CHAN_SIM) +test=$$test +seed=$$seed > $$log 2>&1 && grep -q "^PASS " $$log; then \
	    echo "PASS: test-chan $$test seed $$seed"; \
	  else \
	    grep -m 12 -e "ERROR" -e "Error" -e "FAIL" $$log || true; \
	    echo "FAIL: test-chan $$test seed $$seed (see $$log)"; failed=1; \
	  fi; \
	done; \
	test $$failed -eq 0 && echo "PASS: test-chan"
