# ============================================================================
# unit.mk
# Channel data path tests
# ============================================================================

UNIT_TESTS += test-chan

CHAN_BUILD := $(BUILD)/chan
CHAN_RTL   := $(shell $(FLIST) rtl/stk_axi.f | grep -v -e stk_rst_sync -e /amap/ -e /port/ -e /regs/ \
                -e /qos/ -e /init/ -e /core/stk_core -e /top/)
CHAN_TB    := dv/chan/tb_chan_rsp.sv dv/chan/tb_rmw.sv dv/chan/tb_chan.sv dv/chan/tb_xbar.sv \
              dv/chan/tb_chan_top.sv
CHAN_SIM   := $(CHAN_BUILD)/Vtb_chan_top

# Each entry is test:seed
CHAN_RUNS := rsp:1 rsp:2 rmw:1 rmw:2 chan:1 chan:2 xbar:1 xbar_nat:1

.PHONY: test-chan

# The slow (init) code is compiled without optimization to save build time,
# and the decoders are split into files that build in parallel.
$(CHAN_SIM): $(CHAN_RTL) $(CHAN_TB) rtl/stk_axi.f dv/chan/unit.mk
	@mkdir -p $(CHAN_BUILD)
	@test -n "$(CHAN_RTL)" || { echo "FAIL: test-chan (no rtl/stk_axi.f)"; exit 1; }
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) \
	  --build-jobs 2 -MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1 OPT_GLOBAL=-O0" \
	  --output-split-cfuncs 2000 --output-split 20000 \
	  --top-module tb_chan_top -Mdir $(CHAN_BUILD)/obj -o ../Vtb_chan_top \
	  $(CHAN_RTL) $(CHAN_TB) > $(CHAN_BUILD)/build.log 2>&1 \
	  || { tail -30 $(CHAN_BUILD)/build.log; echo "FAIL: test-chan (build, see $(CHAN_BUILD)/build.log)"; exit 1; }

TEST_MODELS_test-chan := $(CHAN_SIM)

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

# ---- Formal ------------------------------------------------------------------
# Each target first runs its harness in Verilator on fixed seeds, where every
# property is a concurrent assertion, and then every task of its .sby file.
# A task passes only on DONE (PASS) with a zero exit code, so a failure, an
# undecided proof or a time-out fails the target.

FORMAL_TARGETS += formal-chan-rsp formal-rmw

.PHONY: formal-chan-rsp formal-rmw

CHAN_FV_DIR      := dv/chan/formal
CHAN_FV_VFLAGS   := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
  --build-jobs 2 -Wno-SYNCASYNCNET -Wno-fatal
CHAN_FV_SEEDS    := 1 2 3
CHAN_RSP_RTL     := rtl/common/stk_pkg.sv rtl/common/stk_ram_1r1w.sv rtl/chan/stk_chan_rsp.sv \
  rtl/core/stk_xbar.sv
CHAN_RSP_FV      := dv/formal/stk_fv_pkg.sv dv/formal/stk_fv_env.sv \
  $(CHAN_FV_DIR)/stk_chan_rsp_fv.sv $(CHAN_FV_DIR)/stk_xbar_fv.sv
CHAN_RSP_TASKS   ?= rsp rsp_cover xbar xbar_cover
RMW_FV_RTL       := rtl/common/stk_pkg.sv rtl/ecc/stk_ecc_pkg.sv rtl/common/stk_ram_1r1w.sv \
  rtl/ecc/stk_ecc_enc.sv rtl/rmw/stk_rmw.sv
RMW_FV           := dv/formal/stk_fv_pkg.sv $(CHAN_FV_DIR)/stk_rmw_fv.sv
RMW_TASKS        ?= prove cover

# Run the tasks of one .sby file: $(1) file, $(2) tasks, $(3) build folder,
# $(4) target name
define chan_sby_tasks
@mkdir -p $(3)
@for task in $(2); do \
	  status=0; \
	  start=$$(date +%s); \
	  sby -f -d $(3)/$$task $(1) $$task > $(3)/$$task.log 2>&1 || status=$$?; \
	  result=$$(grep -o 'DONE ([A-Z]*' $(3)/$$task.log | tail -1 | cut -c7-); \
	  echo "$(4) $$task: $${result:-no result} in $$(( $$(date +%s) - start )) s"; \
	  grep -q 'DONE (PASS' $(3)/$$task.log && [ $$status -eq 0 ] \
	    || { tail -5 $(3)/$$task.log; echo "FAIL: $(4) $$task"; exit 1; }; \
	done
endef

# ---- Response buffer and crossbar ----------------------------------------------

$(CHAN_BUILD)/fv_rsp/Vtb_chan_rsp_fv: $(CHAN_RSP_RTL) $(CHAN_RSP_FV) \
    $(CHAN_FV_DIR)/tb_chan_rsp_fv.sv dv/chan/unit.mk
	@mkdir -p $(CHAN_BUILD)/fv_rsp
	$(VERILATOR) $(UNIT_VFLAGS) $(CHAN_FV_VFLAGS) --top-module tb_chan_rsp_fv -Mdir $(CHAN_BUILD)/fv_rsp/obj \
	  -o ../Vtb_chan_rsp_fv $(CHAN_RSP_RTL) $(CHAN_RSP_FV) $(CHAN_FV_DIR)/tb_chan_rsp_fv.sv \
	  > $(CHAN_BUILD)/fv_rsp/build.log 2>&1 \
	  || { tail -40 $(CHAN_BUILD)/fv_rsp/build.log; echo "FAIL: formal-chan-rsp (build)"; exit 1; }

formal-chan-rsp: $(CHAN_BUILD)/fv_rsp/Vtb_chan_rsp_fv
	@for seed in $(CHAN_FV_SEEDS); do \
	  log=$(CHAN_BUILD)/fv_rsp/sim.$$seed.log; \
	  $(CHAN_BUILD)/fv_rsp/Vtb_chan_rsp_fv +seed=$$seed +verilator+seed+$$seed > $$log 2>&1 || true; \
	  grep '^tb_chan_rsp_fv\|^FAIL\|Error\|failed' $$log | head -3; \
	  grep -q '^PASS: tb_chan_rsp_fv' $$log \
	    || { echo "FAIL: formal-chan-rsp (simulation, seed $$seed)"; exit 1; }; \
	done
	$(call chan_sby_tasks,$(CHAN_FV_DIR)/stk_chan_rsp.sby,$(CHAN_RSP_TASKS),$(CHAN_BUILD)/formal,formal-chan-rsp)
	@echo "PASS: formal-chan-rsp"

# ---- RMW old-data slots and poison ----------------------------------------------
# The simulation runs the full harness, with the codeword check, at WL 4, 31
# and a random WL.

RMW_FV_RUNS := 1:4 2:31 3:0

$(CHAN_BUILD)/fv_rmw/Vtb_rmw_fv: $(RMW_FV_RTL) $(RMW_FV) $(CHAN_FV_DIR)/tb_rmw_fv.sv dv/chan/unit.mk
	@mkdir -p $(CHAN_BUILD)/fv_rmw
	$(VERILATOR) $(UNIT_VFLAGS) $(CHAN_FV_VFLAGS) --top-module tb_rmw_fv -Mdir $(CHAN_BUILD)/fv_rmw/obj \
	  -o ../Vtb_rmw_fv $(RMW_FV_RTL) $(RMW_FV) $(CHAN_FV_DIR)/tb_rmw_fv.sv \
	  > $(CHAN_BUILD)/fv_rmw/build.log 2>&1 \
	  || { tail -40 $(CHAN_BUILD)/fv_rmw/build.log; echo "FAIL: formal-rmw (build)"; exit 1; }

formal-rmw: $(CHAN_BUILD)/fv_rmw/Vtb_rmw_fv
	@for run in $(RMW_FV_RUNS); do \
	  seed=$${run%%:*}; wl=$${run##*:}; \
	  log=$(CHAN_BUILD)/fv_rmw/sim.$$seed.log; \
	  if [ $$wl -eq 0 ]; then wl_arg=""; else wl_arg="+wl=$$wl"; fi; \
	  $(CHAN_BUILD)/fv_rmw/Vtb_rmw_fv +seed=$$seed +verilator+seed+$$seed $$wl_arg > $$log 2>&1 || true; \
	  grep '^tb_rmw_fv\|^FAIL\|Error\|failed' $$log | head -3; \
	  grep -q '^PASS: tb_rmw_fv' $$log \
	    || { echo "FAIL: formal-rmw (simulation, seed $$seed)"; exit 1; }; \
	done
	$(call chan_sby_tasks,$(CHAN_FV_DIR)/stk_rmw.sby,$(RMW_TASKS),$(CHAN_BUILD)/formal,formal-rmw)
	@echo "PASS: formal-rmw"
