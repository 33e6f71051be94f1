# ============================================================================
# unit.mk
# Address map unit tests
# ============================================================================

UNIT_TESTS += test-amap test-amap-rule-rows

AMAP_BUILD := $(BUILD)/amap
AMAP_SRCS  := rtl/common/stk_pkg.sv $(shell $(FLIST) rtl/amap/stk_amap.f) dv/amap/tb_amap.sv
AMAP_BIN   := $(AMAP_BUILD)/obj/Vtb_amap

.PHONY: test-amap test-amap-rule-rows
$(AMAP_BIN): $(AMAP_SRCS)
	@mkdir -p $(AMAP_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --x-assign unique --x-initial unique -CFLAGS -O1 $(LINT_WAIVERS) \
	  --build-jobs 2 -Mdir $(AMAP_BUILD)/obj --top-module tb_amap $(AMAP_SRCS) \
	  > $(AMAP_BUILD)/build.log 2>&1 || { echo "FAIL: amap build (see $(AMAP_BUILD)/build.log)"; exit 1; }

TEST_MODELS_test-amap := $(AMAP_BIN)

test-amap: $(AMAP_BIN)
	@$(AMAP_BIN) +verilator+seed+1 +verilator+rand+reset+2 | tee $(AMAP_BUILD)/run.log
	@grep -q "^PASS: test-amap" $(AMAP_BUILD)/run.log || { echo "FAIL: test-amap"; exit 1; }

# Tenants that the conflict rule's row count allows, with selects at or
# above WIN_LOG2, against the rows the map really reaches
test-amap-rule-rows: $(AMAP_BIN)
	@$(AMAP_BIN) +verilator+seed+1 +verilator+rand+reset+2 +rule_rows | tee $(AMAP_BUILD)/rule_rows.log
	@grep -q "^PASS: test-amap-rule-rows" $(AMAP_BUILD)/rule_rows.log || { echo "FAIL: test-amap-rule-rows"; exit 1; }
