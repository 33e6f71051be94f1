# ============================================================================
# unit.mk
# stk_regs unit test
# ============================================================================

UNIT_TESTS += test-regs

REGS_BUILD := $(BUILD)/regs
REGS_RTL   := rtl/common/stk_pkg.sv \
              rtl/regs/stk_regs_pkg.sv \
              rtl/regs/stk_regs_map.sv \
              rtl/regs/stk_regs_conflict.sv \
              rtl/regs/stk_regs_ecc.sv \
              rtl/regs/stk_regs_timing.sv \
              rtl/regs/stk_regs_qos.sv \
              rtl/regs/stk_regs_err.sv \
              rtl/regs/stk_regs_cnt_tenant.sv \
              rtl/regs/stk_regs_cnt.sv \
              rtl/regs/stk_regs.sv
REGS_TB    := dv/regs/stk_regs_if.sv \
              dv/regs/tb_regs_pkg.sv \
              dv/regs/tb_regs.sv \
              dv/regs/stk_regs_header.c
REGS_TABLE := dv/tests/cases/regs_map.txt
REGS_SEED  ?= 1

.PHONY: test-regs

# The stk_axi build is tested in full, and the stk_nat build again for its
# eight latency inputs and its port registers.
REGS_VARIANTS := axi nat
REGS_DEFINE_axi :=
REGS_DEFINE_nat := +define+TB_NAT

$(REGS_BUILD)/%/obj/Vtb_regs: $(REGS_RTL) $(REGS_TB) rtl/regs/stk_hbmc_regs.h dv/regs/unit.mk
	@mkdir -p $(REGS_BUILD)/$*
	$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -j 2 --build-jobs 2 \
	  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) $(REGS_DEFINE_$*) \
	  --x-assign unique --x-initial unique \
	  -CFLAGS "-O1 -I$(CURDIR)/rtl/regs" \
	  -Mdir $(REGS_BUILD)/$*/obj --top-module tb_regs \
	  $(REGS_RTL) $(REGS_TB) > $(REGS_BUILD)/$*/build.log 2>&1 \
	  || { tail -40 $(REGS_BUILD)/$*/build.log; echo "FAIL: test-regs build ($*)"; exit 1; }

TEST_MODELS_test-regs := $(foreach v,$(REGS_VARIANTS),$(REGS_BUILD)/$(v)/obj/Vtb_regs)

test-regs: $(foreach v,$(REGS_VARIANTS),$(REGS_BUILD)/$(v)/obj/Vtb_regs)
	@for variant in $(REGS_VARIANTS); do \
	  echo "test-regs: $$variant"; \
	  $(REGS_BUILD)/$$variant/obj/Vtb_regs +table=$(REGS_TABLE) \
	    +verilator+seed+$(REGS_SEED) +verilator+rand+reset+2 || exit 1; \
	done
