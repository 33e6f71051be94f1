# ============================================================================
# unit.mk
# stk_qos unit test, built for four and for eight ports
# ============================================================================

UNIT_TESTS += test-qos

QOS_BUILD := $(BUILD)/qos
QOS_RTL   := rtl/common/stk_pkg.sv \
             rtl/common/stk_find_first.sv \
             rtl/common/stk_rr_arb.sv \
             rtl/qos/stk_qos_wait.sv \
             rtl/qos/stk_qos_tokens.sv \
             rtl/qos/stk_qos.sv
QOS_TB    := dv/qos/stk_qos_if.sv \
             dv/qos/tb_qos_pkg.sv \
             dv/qos/tb_qos.sv
QOS_SEED  ?= 1
QOS_PORTS := 4 8

.PHONY: test-qos

$(QOS_BUILD)/p%/Vtb_qos: $(QOS_RTL) $(QOS_TB) dv/qos/unit.mk
	@mkdir -p $(QOS_BUILD)/p$*
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 \
	  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) \
	  --x-assign unique --x-initial unique -CFLAGS -O1 +define+TB_QOS_PORTS=$* \
	  -Mdir $(QOS_BUILD)/p$* --top-module tb_qos \
	  $(QOS_RTL) $(QOS_TB) > $(QOS_BUILD)/p$*/build.log 2>&1 \
	  || { tail -40 $(QOS_BUILD)/p$*/build.log; echo "FAIL: test-qos build ($* ports)"; exit 1; }

TEST_MODELS_test-qos := $(foreach n,$(QOS_PORTS),$(QOS_BUILD)/p$(n)/Vtb_qos)

test-qos: $(foreach n,$(QOS_PORTS),$(QOS_BUILD)/p$(n)/Vtb_qos)
	@for n in $(QOS_PORTS); do \
	  $(QOS_BUILD)/p$$n/Vtb_qos +verilator+seed+$(QOS_SEED) +verilator+rand+reset+2 \
	    | tee $(QOS_BUILD)/p$$n/run.log; \
	  grep -q "^PASS: test-qos $$n ports" $(QOS_BUILD)/p$$n/run.log \
	    || { echo "FAIL: test-qos ($$n ports, no PASS line)"; exit 1; }; \
	done
	@echo "PASS: test-qos"
