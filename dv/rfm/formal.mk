# ============================================================================
# formal.mk
# Refresh-management channel formal target
# ============================================================================
#
# formal-rfm first runs the harness in Verilator on fixed seeds, where every
# property is a concurrent assertion, and then every task of its .sby file.
# A seed passes only when the testbench prints PASS and no assertion fails.
# A task passes only on DONE (PASS) with a zero exit code, so a failure, an
# undecided proof or a time-out fails the target. Every seed and task runs
# even after a failure, and the failing properties are listed by name. In a
# prove task they come from the base case or from the induction step, whose
# trace need not be reachable.

FORMAL_TARGETS += formal-rfm

.PHONY: formal-rfm

RFM_FV_DIR    := dv/rfm/formal
RFM_FV_BUILD  := $(BUILD)/rfm/formal
RFM_FV_RTL    := rtl/common/stk_pkg.sv rtl/rfm/stk_rfm_pkg.sv rtl/common/stk_ram_1r1w.sv \
  rtl/rfm/stk_rfm_raa.sv rtl/rfm/stk_rfm_track.sv rtl/rfm/stk_rfm_chan.sv
RFM_FV        := dv/formal/stk_fv_pkg.sv dv/formal/stk_fv_env.sv $(RFM_FV_DIR)/stk_rfm_chan_fv.sv
RFM_FV_SIM    := $(RFM_FV_BUILD)/sim/Vtb_rfm_chan_fv
RFM_FV_SEEDS  := 1 2 3
RFM_FV_TASKS  ?= prove bmc progress cover cover_serve
RFM_FV_VFLAGS := --binary --timing --assert -O2 --x-assign unique --x-initial unique \
  --build-jobs 2 -Wno-SYNCASYNCNET -Wno-fatal

$(RFM_FV_SIM): $(RFM_FV_RTL) $(RFM_FV) $(RFM_FV_DIR)/tb_rfm_chan_fv.sv dv/rfm/formal.mk
	@mkdir -p $(RFM_FV_BUILD)/sim
	$(VERILATOR) $(UNIT_VFLAGS) $(RFM_FV_VFLAGS) --top-module tb_rfm_chan_fv -Mdir $(RFM_FV_BUILD)/sim/obj \
	  -o ../Vtb_rfm_chan_fv $(RFM_FV_RTL) $(RFM_FV) $(RFM_FV_DIR)/tb_rfm_chan_fv.sv \
	  > $(RFM_FV_BUILD)/sim/build.log 2>&1 \
	  || { tail -40 $(RFM_FV_BUILD)/sim/build.log; echo "FAIL: formal-rfm (build)"; exit 1; }

formal-rfm: $(RFM_FV_SIM) $(RFM_FV_DIR)/stk_rfm_chan.sby
	@failed=""; \
	for seed in $(RFM_FV_SEEDS); do \
	  log=$(RFM_FV_BUILD)/sim/sim.$$seed.log; \
	  $(RFM_FV_SIM) +seed=$$seed +verilator+seed+$$seed +verilator+error+limit+1000000 > $$log 2>&1 || true; \
	  grep '^tb_rfm_chan_fv' $$log || true; \
	  props=$$(grep -o 'Assertion failed in [^ :]*' $$log | sed 's/.*tb_rfm_chan_fv\.//' | sort | uniq -c \
	    | awk '{printf " %s (%s)", $$2, $$1}' || true); \
	  if grep -q '^PASS: tb_rfm_chan_fv' $$log && [ -z "$$props" ] && ! grep -q '%Error' $$log; then \
	    echo "formal-rfm simulation seed $$seed: PASS"; \
	  else \
	    echo "formal-rfm simulation seed $$seed: FAIL, failing properties:$${props:- none} (see $$log)"; \
	    failed="$$failed sim.$$seed"; \
	  fi; \
	done; \
	mkdir -p $(RFM_FV_BUILD); \
	for task in $(RFM_FV_TASKS); do \
	  status=0; \
	  start=$$(date +%s); \
	  sby -f -d $(RFM_FV_BUILD)/$$task $(RFM_FV_DIR)/stk_rfm_chan.sby $$task \
	    > $(RFM_FV_BUILD)/$$task.log 2>&1 || status=$$?; \
	  result=$$(grep -o 'DONE ([A-Z]*' $(RFM_FV_BUILD)/$$task.log | tail -1 | cut -c7-); \
	  echo "formal-rfm $$task: $${result:-no result} in $$(( $$(date +%s) - start )) s"; \
	  props=$$(grep -o 'Assert failed in stk_rfm_chan_fv: [^ ]*' $(RFM_FV_BUILD)/$$task.log \
	    | sed 's/.*: //' | sort -u | tr '\n' ' ' || true); \
	  [ -z "$$props" ] || echo "formal-rfm $$task: failed assertions: $$props"; \
	  props=$$(grep -o 'Unreached cover statement at stk_rfm_chan_fv: [^ ]*' $(RFM_FV_BUILD)/$$task.log \
	    | sed 's/.*: //' | sort -u | tr '\n' ' ' || true); \
	  [ -z "$$props" ] || echo "formal-rfm $$task: unreached cover points: $$props"; \
	  grep -q 'DONE (PASS' $(RFM_FV_BUILD)/$$task.log && [ $$status -eq 0 ] \
	    || failed="$$failed $$task"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL: formal-rfm ($$failed )"; exit 1; fi
	@echo "PASS: formal-rfm"
