# ============================================================================
# syn.mk
# Synthesis and pre-placement timing through the OpenROAD flow
# ============================================================================

# make synth SYN_TOP=<module> [SYN_F=<file list>]
# RAM wrappers above 4,096 bits map to the register-file macros
# (STK_RAM_MACROS), whose views are added to every run.
# The file list names the sources in dependency order, and rtl/common/stk_pkg.sv
# is put first when the list does not name it. A line "-f <list>" includes
# another list (syn/stk_flist.sh). Hold slack before placement is
# reported but not enforced, because the clock is still ideal.

SYN_TOP           ?= stk_axi
SYN_F_stk_axi     := rtl/stk_axi.f
SYN_F_stk_nat     := rtl/stk_nat.f
SYN_F_stk_ecc_dec := rtl/ecc/stk_ecc.f
SYN_F_stk_ecc_enc := rtl/ecc/stk_ecc.f
SYN_F             ?= $(SYN_F_$(SYN_TOP))
SYN_CORES         ?= 2
SYN_WORK           = $(abspath $(BUILD)/syn/$(SYN_TOP))
SYN_LIST           = $(if $(SYN_F),$(shell $(FLIST) $(SYN_F)))
SYN_PKG            = $(if $(filter rtl/common/stk_pkg.sv,$(SYN_LIST)),,rtl/common/stk_pkg.sv)
SYN_FILES          = $(abspath $(SYN_PKG) $(SYN_LIST) rtl/common/stk_ram_tiles.sv)
SYN_MACROS         = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYN_MACRO_LEFS     = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
SYN_MACRO_LIBS     = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
SYN_REPORTS        = $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base
SYN_TIMING         = $(SYN_WORK)/timing_wc.rpt
SYN_FLOW           = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                     DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) \
                     SYN_DIR=$(abspath syn) SYN_TOP=$(SYN_TOP) SYN_FILES="$(SYN_FILES)" \
                     NUM_CORES=$(SYN_CORES) SYN_MACRO_LEFS="$(SYN_MACRO_LEFS)" \
                     SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)"

.PHONY: synth synth-netlist synth-block

# ---- One unit ----------------------------------------------------------------

synth: synth-netlist
	@$(SYN_TIME_AND_REPORT)

synth-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: synth needs FLOW_HOME"; exit 1; }
	@test -n "$(SYN_F)" -a -f "$(SYN_F)" || { echo "FAIL: synth has no file list for $(SYN_TOP) (set SYN_F)"; exit 1; }
	@test -n "$(SYN_LIST)" || { echo "FAIL: synth cannot expand $(SYN_F)"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_TIMING)
	@echo "synth: $(SYN_TOP) from $(SYN_F), log in $(SYN_WORK)/synth.log"
	@$(SYN_FLOW) synth > $(SYN_WORK)/synth.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/synth.log; echo "FAIL: synth $(SYN_TOP)"; exit 1; }

# ---- Whole block -------------------------------------------------------------
# make -j2 synth-block SYN_TOP=stk_axi (or stk_nat)
# The four channels are the same netlist, so stk_chan is synthesized once with
# its hierarchy kept and the top's configuration, the rest of the block with
# the channels as black boxes, and the block is timed with both netlists
# linked. The two syntheses are independent and run together under -j2.
# Cells and area add four channels to the rest. read_slang refuses a black box
# with type parameters, so the channels are emptied after elaboration
# instead, with a nominal cost that the flow's hierarchy pass needs.
# The rest stops at the Yosys netlist: the flow's database step needs a
# layout view of every cell and the channel black boxes have none, so the
# block is first read as a whole in the timing run.
# make synth-block-report links and times the two netlists again.

SYN_CHAN_CFG_stk_nat := CFG stk_pkg::STK_CFG_NAT
SYN_CHAN_CFG          = $(SYN_CHAN_CFG_$(SYN_TOP))
SYN_CHAN_WORK         = $(abspath $(BUILD)/syn/stk_chan_$(SYN_TOP))
SYN_CHAN_NETLIST      = $(SYN_CHAN_WORK)/results/asap7/stk_chan/base/1_2_yosys.v
SYN_CHAN_STAT         = $(SYN_CHAN_WORK)/reports/asap7/stk_chan/base/synth_stat.txt
SYN_RESULTS           = $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_CANON             = $(SYN_RESULTS)/1_1_yosys_canonicalize.rtlil

.PHONY: synth-block-chan synth-block-rest

synth-block: synth-block-chan synth-block-rest
	@$(MAKE) --no-print-directory synth-block-report SYN_TOP=$(SYN_TOP)

synth-block-chan:
	@test -n "$(SYN_F)" -a -f "$(SYN_F)" || { echo "FAIL: synth-block has no file list for $(SYN_TOP)"; exit 1; }
	@$(MAKE) --no-print-directory synth-netlist SYN_TOP=stk_chan SYN_F=rtl/chan/stk_chan.f \
	  SYNTH_HIERARCHICAL=1 SYN_WORK=$(SYN_CHAN_WORK) \
	  $(if $(SYN_CHAN_CFG),VERILOG_TOP_PARAMS="$(SYN_CHAN_CFG)")

synth-block-rest:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: synth-block needs FLOW_HOME"; exit 1; }
	@test -n "$(SYN_F)" -a -f "$(SYN_F)" || { echo "FAIL: synth-block has no file list for $(SYN_TOP)"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_TIMING)
	@echo "synth-block: $(SYN_TOP) without its channels, log in $(SYN_WORK)/synth.log"
	@$(SYN_FLOW) SYNTH_HIERARCHICAL=1 $(SYN_CANON) > $(SYN_WORK)/synth.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/synth.log; echo "FAIL: synth-block $(SYN_TOP) elaboration"; exit 1; }
	@$(YOSYS) -q -p "read_rtlil $(SYN_CANON); blackbox stk_chan\$$$(SYN_TOP).u_core.g_chan*; \
	  setattr -mod -set gate_cost_equivalent 100000 =stk_chan\$$$(SYN_TOP).u_core.g_chan*; \
	  write_rtlil $(SYN_CANON)" >> $(SYN_WORK)/synth.log 2>&1 \
	  || { echo "FAIL: synth-block $(SYN_TOP) channel black boxes"; exit 1; }
	@$(SYN_FLOW) SYNTH_HIERARCHICAL=1 $(SYN_RESULTS)/1_2_yosys.v >> $(SYN_WORK)/synth.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/synth.log; echo "FAIL: synth-block $(SYN_TOP)"; exit 1; }
	@cp $(SYN_RESULTS)/1_2_yosys.sdc $(SYN_RESULTS)/1_synth.sdc

.PHONY: synth-block-report
synth-block-report:
	@channels=$$(grep -c '^ *\\stk_chan\$$$(SYN_TOP)\.u_core\.g_chan\[[0-9]*\]\.u_chan ' $(SYN_RESULTS)/1_2_yosys.v); \
	 test "$$channels" = 4 || { echo "FAIL: synth-block $(SYN_TOP): $$channels channel instances, not 4"; exit 1; }; \
	 sed 's/^\( *\)\\stk_chan\$$$(SYN_TOP)\.u_core\.g_chan\[[0-9]*\]\.u_chan /\1stk_chan /' \
	   $(SYN_RESULTS)/1_2_yosys.v > $(SYN_RESULTS)/1_2_block.v; \
	 cat $(SYN_CHAN_NETLIST) >> $(SYN_RESULTS)/1_2_block.v
	@$(SYN_TIME_AND_REPORT)

# ---- Timing and report -------------------------------------------------------
# A block run adds four channels (the netlist 1_2_block.v) to the cells and
# area of the rest, whose count holds the four black boxes as cells.

SYN_BLOCK = $(filter synth-block-report,$(MAKECMDGOALS))

define SYN_TIME_AND_REPORT
SYN_TIMING_REPORT=$(SYN_TIMING) SYN_NETLIST=$(if $(SYN_BLOCK),1_2_block.v,1_2_yosys.v) \
  $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) > $(SYN_WORK)/timing.log 2>&1 \
  || { tail -20 $(SYN_WORK)/timing.log; echo "FAIL: timing $(SYN_TOP)"; exit 1; }; \
cells=$$(awk '/cells$$/ && $$1 ~ /^[0-9]+$$/ {n = $$1} END {print n}' $(SYN_REPORTS)/synth_stat.txt); \
area=$$(awk '/Chip area/ {a = $$NF} END {print a}' $(SYN_REPORTS)/synth_stat.txt); \
test -n "$$cells" -a -n "$$area" || { echo "FAIL: synth $(SYN_TOP): no cell count in synth_stat.txt"; exit 1; }; \
if test -n "$(SYN_BLOCK)"; then \
  chan_cells=$$(awk '/cells$$/ && $$1 ~ /^[0-9]+$$/ {n = $$1} END {print n}' $(SYN_CHAN_STAT)); \
  chan_area=$$(awk '/Chip area/ {a = $$NF} END {print a}' $(SYN_CHAN_STAT)); \
  test -n "$$chan_cells" -a -n "$$chan_area" || { echo "FAIL: synth-block: no stk_chan cell count"; exit 1; }; \
  echo "synth: stk_chan cells $$chan_cells, area $$chan_area um^2 (each of four)"; \
  echo "synth: $(SYN_TOP) without channels cells $$((cells - 4)), area $$area um^2"; \
  cells=$$((cells - 4 + 4 * chan_cells)); \
  area=$$(awk -v a="$$area" -v c="$$chan_area" 'BEGIN {printf "%.1f", a + 4 * c}'); \
fi; \
slack=$$(awk '$$1 == "corner" && $$2 == "WC" && $$3 == "worst_setup_slack" {print $$4}' $(SYN_TIMING)); \
hold=$$(awk '$$1 == "corner" && $$2 == "BC" && $$3 == "worst_hold_slack" {print $$4}' $(SYN_TIMING)); \
inner=$$(awk '$$1 == "corner" && $$2 == "WC" && $$3 == "register_to_register_slack" {print $$4}' $(SYN_TIMING)); \
test -n "$$slack" -a -n "$$hold" || { echo "FAIL: synth $(SYN_TOP): no slack in $(SYN_TIMING)"; exit 1; }; \
echo "synth: $(SYN_TOP) cells $$cells, area $$area um^2"; \
echo "synth: $(SYN_TOP) worst setup slack $$slack ps at WC, worst hold slack $$hold ps at BC (before placement)"; \
if test -n "$$inner"; then echo "synth: $(SYN_TOP) worst register-to-register setup slack $$inner ps at WC"; \
else echo "synth: $(SYN_TOP) has no register-to-register path"; fi; \
awk '$$1 == "endpoint" {printf "synth: $(SYN_TOP)   endpoints in %-32s slack %s ps\n", $$2, $$4}' $(SYN_TIMING); \
echo "synth: ten worst paths in $(SYN_TIMING)"; \
awk -v s="$$slack" 'BEGIN {exit !(s + 0 >= 0)}' || { echo "FAIL: synth $(SYN_TOP): negative setup slack"; exit 1; }; \
echo "PASS: synth $(SYN_TOP)"
endef
