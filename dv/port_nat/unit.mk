# ============================================================================
# unit.mk
# Native port unit test
# ============================================================================

UNIT_TESTS += test-port-nat

PORT_NAT_BUILD := $(BUILD)/port_nat
PORT_NAT_SRCS  := rtl/common/stk_pkg.sv rtl/amap/stk_amap_pkg.sv rtl/port/stk_port_pkg.sv \
                  rtl/common/stk_ram_1r1w.sv rtl/common/stk_fifo.sv rtl/common/stk_find_first.sv \
                  rtl/common/stk_rr_arb.sv rtl/amap/stk_amap.sv rtl/port/stk_port_alloc.sv \
                  rtl/port/stk_port_ram_fifo.sv rtl/port/stk_port_stamp.sv rtl/port/stk_port_rbuf.sv \
                  rtl/port/stk_port_wbuf.sv rtl/port/stk_port_tq.sv rtl/port/stk_port_map.sv \
                  rtl/port/stk_port_nat_credit.sv \
                  rtl/port/stk_port_nat_rsp.sv rtl/port/stk_port_nat_front.sv rtl/port/stk_port_nat.sv \
                  dv/port_nat/tb_port_nat_pkg.sv dv/port_nat/tb_port_nat.sv
PORT_NAT_BIN   := $(PORT_NAT_BUILD)/obj/Vtb_port_nat

$(PORT_NAT_BIN): $(PORT_NAT_SRCS)
	@mkdir -p $(PORT_NAT_BUILD)
	@$(VERILATOR) $(UNIT_VFLAGS) --binary --timing --assert --x-assign unique --x-initial unique -CFLAGS -O1 $(LINT_WAIVERS) \
	  --build-jobs 2 -Mdir $(PORT_NAT_BUILD)/obj --top-module tb_port_nat $(PORT_NAT_SRCS) \
	  > $(PORT_NAT_BUILD)/build.log 2>&1 || { echo "FAIL: port-nat build (see $(PORT_NAT_BUILD)/build.log)"; exit 1; }

TEST_MODELS_test-port-nat := $(PORT_NAT_BIN)

.PHONY: test-port-nat
test-port-nat: $(PORT_NAT_BIN)
	@$(PORT_NAT_BIN) +verilator+seed+1 +verilator+rand+reset+2 | tee $(PORT_NAT_BUILD)/run.log
	@grep -q "^PASS: test-port-nat" $(PORT_NAT_BUILD)/run.log || { echo "FAIL: test-port-nat"; exit 1; }
