# ============================================================================
# unit.mk
# AXI port unit test
# ============================================================================

UNIT_TESTS += test-port

PORT_BUILD := $(BUILD)/port
PORT_SRCS  := rtl/common/stk_pkg.sv rtl/common/stk_fifo.sv rtl/common/stk_ram_1r1w.sv \
              rtl/common/stk_find_first.sv rtl/common/stk_rr_arb.sv \
              $(shell cat rtl/amap/stk_amap.f rtl/port/stk_port.f) \
              dv/port/tb_port_if.sv dv/port/tb_port_pkg.sv dv/port/tb_port.sv
PORT_BIN   := $(PORT_BUILD)/obj/Vtb_port

# Checks that fail at this revision, each listed in doc/known_issues.rst. The
# testbench reports them as XFAIL and fails if one of them passes.
PORT_KNOWN_FAIL := write_isolation

# UNOPTFLAT: the testbench grants from adm_valid through one array, which
# Verilator reports as a loop although no element depends on itself.
$(PORT_BIN): $(PORT_SRCS)
	@mkdir -p $(PORT_BUILD)
	@$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -CFLAGS -O1 $(LINT_WAIVERS) -Wno-UNOPTFLAT \
	  --build-jobs 2 -Mdir $(PORT_BUILD)/obj --top-module tb_port $(PORT_SRCS) \
	  > $(PORT_BUILD)/build.log 2>&1 || { echo "FAIL: port build (see $(PORT_BUILD)/build.log)"; exit 1; }

.PHONY: test-port
test-port: $(PORT_BIN)
	@$(PORT_BIN) +verilator+seed+1 +verilator+rand+reset+2 +known_fail=$(PORT_KNOWN_FAIL) \
	  | tee $(PORT_BUILD)/run.log
	@grep -q "^PASS: test-port" $(PORT_BUILD)/run.log || { echo "FAIL: test-port"; exit 1; }
