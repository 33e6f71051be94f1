# ============================================================================
# unit.mk
# AXI port unit test
# ============================================================================

UNIT_TESTS += test-port

PORT_BUILD := $(BUILD)/port
PORT_SRCS  := rtl/common/stk_pkg.sv rtl/common/stk_fifo.sv rtl/common/stk_ram_1r1w.sv \
              rtl/common/stk_find_first.sv rtl/common/stk_rr_arb.sv \
              $(shell $(FLIST) rtl/amap/stk_amap.f rtl/port/stk_port.f) \
              dv/port/tb_port_if.sv dv/port/tb_port_pkg.sv dv/port/tb_port.sv
PORT_BIN   := $(PORT_BUILD)/obj/Vtb_port

# Checks that fail at this revision, each listed in doc/known_issues.rst. The
# testbench reports them as XFAIL and fails if one of them passes.
PORT_KNOWN_FAIL := write_isolation

# UNOPTFLAT: the testbench grants from adm_valid through one array, which
# Verilator reports as a loop although no element depends on itself.
$(PORT_BIN): $(PORT_SRCS)
	@mkdir -p $(PORT_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --x-assign unique --x-initial unique -CFLAGS -O1 $(LINT_WAIVERS) -Wno-UNOPTFLAT \
	  --build-jobs 2 -Mdir $(PORT_BUILD)/obj --top-module tb_port $(PORT_SRCS) \
	  > $(PORT_BUILD)/build.log 2>&1 || { echo "FAIL: port build (see $(PORT_BUILD)/build.log)"; exit 1; }

.PHONY: test-port
test-port: $(PORT_BIN)
	@$(PORT_BIN) +verilator+seed+1 +verilator+rand+reset+2 +known_fail=$(PORT_KNOWN_FAIL) \
	  | tee $(PORT_BUILD)/run.log
	@grep -q "^PASS: test-port" $(PORT_BUILD)/run.log || { echo "FAIL: test-port"; exit 1; }

# ---- Read release harness in simulation -----------------------------------------
# The assertions of stk_port_release_fv under random legal stimulus, the size
# of the proof, on fixed seeds. Each run ends with a drain that must leave the
# port idle.

PORT_FV_BUILD := $(PORT_BUILD)/fv
PORT_FV_RTL   := rtl/common/stk_pkg.sv rtl/common/stk_find_first.sv rtl/common/stk_rr_arb.sv \
                 rtl/common/stk_fifo.sv rtl/common/stk_ram_1r1w.sv rtl/port/stk_port_pkg.sv \
                 rtl/port/stk_port_alloc.sv rtl/port/stk_port_split.sv \
                 rtl/port/stk_port_id_order.sv rtl/port/stk_port_tracker.sv \
                 rtl/port/stk_port_stamp.sv rtl/port/stk_port_rbuf.sv rtl/port/stk_port_admit.sv \
                 rtl/port/stk_port_release.sv
PORT_FV_TB    := dv/formal/stk_fv_pkg.sv dv/formal/stk_fv_env.sv dv/port/formal/stk_port_release_fv.sv \
                 dv/port/formal/tb_port_release_fv.sv
PORT_FV_BIN   := $(PORT_FV_BUILD)/Vtb_port_release_fv
PORT_FV_SEEDS := 1 2 3

$(PORT_FV_BIN): $(PORT_FV_RTL) $(PORT_FV_TB) dv/port/unit.mk
	@mkdir -p $(PORT_FV_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -O2 --x-assign unique --x-initial unique \
	  --build-jobs 2 $(LINT_WAIVERS) --top-module tb_port_release_fv \
	  -Mdir $(PORT_FV_BUILD)/obj -o ../Vtb_port_release_fv $(PORT_FV_RTL) $(PORT_FV_TB) \
	  > $(PORT_FV_BUILD)/build.log 2>&1 \
	  || { tail -40 $(PORT_FV_BUILD)/build.log; echo "FAIL: test-port-fv (build)"; exit 1; }

.PHONY: test-port-fv formal-port
test-port-fv: $(PORT_FV_BIN)
	@for seed in $(PORT_FV_SEEDS); do \
	  log=$(PORT_FV_BUILD)/test.$$seed.log; \
	  $(PORT_FV_BIN) +seed=$$seed +cycles=20000 > $$log 2>&1 || true; \
	  grep '^tb_port_release_fv\|^FAIL\|Error' $$log | head -3; \
	  grep -q '^PASS: tb_port_release_fv' $$log || { echo "FAIL: test-port-fv (seed $$seed)"; exit 1; }; \
	done
	@echo "PASS: test-port-fv"

test-port: test-port-fv

TEST_MODELS_test-port := $(PORT_BIN) $(PORT_FV_BIN)

# ---- Formal: read release ---------------------------------------------------------
# An undecided proof, a time-out or an unreached cover point fails the target.

FORMAL_TARGETS    += formal-port
PORT_FORMAL_TASKS ?= prove cover

formal-port: test-port-fv
	@mkdir -p $(PORT_BUILD)/formal
	@for task in $(PORT_FORMAL_TASKS); do \
	  status=0; \
	  sby -f -d $(PORT_BUILD)/formal/$$task dv/port/formal/stk_port_release.sby $$task \
	    > $(PORT_BUILD)/formal/$$task.log 2>&1 || status=$$?; \
	  tail -3 $(PORT_BUILD)/formal/$$task.log; \
	  grep -q 'DONE (PASS' $(PORT_BUILD)/formal/$$task.log && [ $$status -eq 0 ] \
	    || { echo "FAIL: formal-port $$task"; exit 1; }; \
	done
	@echo "PASS: formal-port"
