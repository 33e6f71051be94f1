# ============================================================================
# unit.mk
# RAM wrapper on the register-file macro models
# ============================================================================

UNIT_TESTS += test-ram

RAM_BUILD := $(BUILD)/ram
RAM_SRC   := rtl/common/stk_ram_1r1w.sv rtl/common/stk_ram_tiles.sv \
  dv/ram/stk_regfile_model.sv dv/ram/fakeregfile_32x46.sv dv/ram/fakeregfile_64x64.sv \
  dv/ram/fakeregfile_128x64.sv dv/ram/tb_ram_shape.sv dv/ram/tb_ram.sv

.PHONY: test-ram

$(RAM_BUILD)/Vtb_ram: $(RAM_SRC) dv/ram/unit.mk
	@mkdir -p $(RAM_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert -O1 -Wno-fatal -Wno-lint -Wno-style \
	  +define+STK_RAM_MACROS --top-module tb_ram -Mdir $(RAM_BUILD)/obj -o ../Vtb_ram \
	  $(RAM_SRC) > $(RAM_BUILD)/build.log 2>&1 \
	  || { tail -30 $(RAM_BUILD)/build.log; echo "FAIL: test-ram (build)"; exit 1; }

TEST_MODELS_test-ram := $(RAM_BUILD)/Vtb_ram

test-ram: $(RAM_BUILD)/Vtb_ram
	@$(RAM_BUILD)/Vtb_ram > $(RAM_BUILD)/run.log 2>&1; \
	  grep -q "^PASS:" $(RAM_BUILD)/run.log && ! grep -q "^ERROR" $(RAM_BUILD)/run.log \
	  || { tail -20 $(RAM_BUILD)/run.log; echo "FAIL: test-ram"; exit 1; }
	@grep "^PASS:" $(RAM_BUILD)/run.log
