# ============================================================================
# unit.mk
# stk_qos unit test
# ============================================================================

UNIT_TESTS += test-qos

QOS_BUILD := $(BUILD)/qos
QOS_RTL   := rtl/common/stk_pkg.sv \
             rtl/common/stk_rr_arb.sv \
             rtl/qos/stk_qos.sv
QOS_TB    := dv/qos/stk_qos_if.sv \
             dv/qos/tb_qos_pkg.sv \
             dv/qos/tb_qos.sv
QOS_SEED  ?= 1

.PHONY: test-qos

$(QOS_BUILD)/obj/Vtb_qos: $(QOS_RTL) $(QOS_TB) dv/qos/unit.mk
	@mkdir -p $(QOS_BUILD)
	$(VERILATOR) --binary --timing --assert -j 2 --build-jobs 2 \
	  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) \
	  --x-assign unique --x-initial unique -CFLAGS -O1 \
	  -Mdir $(QOS_BUILD)/obj --top-module tb_qos \
	  $(QOS_RTL) $(QOS_TB) > $(QOS_BUILD)/build.log 2>&1 \
	  || { tail -40 $(QOS_BUILD)/build.log; echo "FAIL: test-qos build"; exit 1; }

test-qos: $(QOS_BUILD)/obj/Vtb_qos
	$(QOS_BUILD)/obj/Vtb_qos +verilator+seed+$(QOS_SEED) +verilator+rand+reset+2 \
	  | tee $(QOS_BUILD)/run.log
	@grep -q "^PASS: test-qos" $(QOS_BUILD)/run.log || { echo "FAIL: test-qos (no PASS line)"; exit 1; }
