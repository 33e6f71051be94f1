# ============================================================================
# unit.mk
# Unit test of the timing checker, refresh, power states and init
# ============================================================================

UNIT_TESTS += test-bank

BANK_BUILD   := $(BUILD)/bank
BANK_SEED    ?= 1
BANK_TB      := $(BANK_BUILD)/obj/stk_bank_tb
BANK_SOURCES := rtl/common/stk_pkg.sv \
                rtl/bank/stk_bank_pkg.sv \
                rtl/bank/stk_bank_timers.sv \
                rtl/bank/stk_bank_chan_timers.sv \
                rtl/bank/stk_bank_ready.sv \
                rtl/bank/stk_bank.sv \
                rtl/ref/stk_ref.sv \
                rtl/ref/stk_power.sv \
                rtl/init/stk_init.sv \
                dv/bank/stk_bank_tb_pkg.sv \
                dv/bank/stk_bank_tb.sv \
                dv/bank/stk_ref_tb.sv \
                dv/bank/stk_init_tb.sv \
                dv/bank/stk_power_tb.sv \
                dv/bank/stk_bank_tb_top.sv

# Optimizing the generated code costs more build time than it saves in run time
BANK_VFLAGS  := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -O1 -j 2 --build-jobs 2 \
                -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"

$(BANK_TB): $(BANK_SOURCES) dv/bank/unit.mk
	@mkdir -p $(BANK_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) $(BANK_VFLAGS) -Mdir $(BANK_BUILD)/obj --top-module stk_bank_tb_top \
	  -o stk_bank_tb $(BANK_SOURCES) > $(BANK_BUILD)/build.log 2>&1 || \
	  { tail -30 $(BANK_BUILD)/build.log; echo "FAIL: test-bank (build)"; exit 1; }

TEST_MODELS_test-bank := $(BANK_TB)

# The second run checks that the timing model flags an early command
.PHONY: test-bank
test-bank: $(BANK_TB)
	@$(BANK_TB) +verilator+seed+$(BANK_SEED) +verilator+rand+reset+2 > $(BANK_BUILD)/test.log 2>&1 || \
	  { tail -30 $(BANK_BUILD)/test.log; echo "FAIL: test-bank"; exit 1; }
	@grep -E "^stk_bank: (pessimism|back-to-back|[0-9]+ (cycles|auto|column))|^stk_ref: per-bank|^stk_power: [0-9]+ PDE" $(BANK_BUILD)/test.log
	@grep -q "^PASS: test-bank" $(BANK_BUILD)/test.log || { echo "FAIL: test-bank (no verdict)"; exit 1; }
	@$(BANK_TB) +verilator+seed+$(BANK_SEED) +inject > $(BANK_BUILD)/inject.log 2>&1 || \
	  { tail -30 $(BANK_BUILD)/inject.log; echo "FAIL: test-bank (checker self-test)"; exit 1; }
	@grep -q "^PASS: stk_bank checker self-test" $(BANK_BUILD)/inject.log || \
	  { echo "FAIL: test-bank (checker self-test verdict)"; exit 1; }
	@echo "PASS: test-bank"
