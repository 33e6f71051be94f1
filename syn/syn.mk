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
# reported but not enforced, because the clock is still ideal. A layout
# variant (PNR_VARIANT, syn/pnr.mk) has a work folder of its own.

SYN_TOP           ?= stk_axi
SYN_F_stk_axi     := rtl/stk_axi.f
SYN_F_stk_nat     := rtl/stk_nat.f
SYN_F_stk_ecc_dec := rtl/ecc/stk_ecc.f
SYN_F_stk_ecc_enc := rtl/ecc/stk_ecc.f
SYN_F             ?= $(SYN_F_$(SYN_TOP))
SYN_CORES         ?= 2
SYN_WORK           = $(abspath $(BUILD)/syn/$(SYN_TOP)$(PNR_VARIANT:%=_%))
SYN_LIST           = $(if $(SYN_F),$(shell $(FLIST) $(SYN_F)))
SYN_PKG            = $(if $(filter rtl/common/stk_pkg.sv,$(SYN_LIST)),,rtl/common/stk_pkg.sv)
SYN_FILES          = $(abspath $(SYN_PKG) $(SYN_LIST) rtl/common/stk_ram_tiles.sv)
SYN_MACROS         = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYN_MACRO_LEFS     = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
SYN_MACRO_LIBS     = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
SYN_REPORTS        = $(SYN_WORK)/reports/asap7/$(SYN_TOP)/base
SYN_TIMING         = $(SYN_WORK)/timing_wc.rpt
SYN_TIMING_HOLD    = $(SYN_WORK)/timing_bc.rpt
SYN_FLOW           = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                     DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_WORK) \
                     SYN_DIR=$(abspath syn) SYN_TOP=$(SYN_TOP) SYN_FILES="$(SYN_FILES)" \
                     NUM_CORES=$(SYN_CORES) SYN_MACRO_LEFS="$(SYN_MACRO_LEFS)" \
                     SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)"

.PHONY: synth synth-netlist synth-block

# Every timing report gives the clock period it was timed at, and a report
# timed at a longer period than the 360 MHz controller clock's fails.
SYN_PERIOD_MAX := 2777.8

define SYN_CHECK_PERIOD
period=$$(awk '$$1 == "clock_period" {print $$2}' $(1)); \
test -n "$$period" || { echo "FAIL: no clock period in $(1)"; exit 1; }; \
awk -v p="$$period" 'BEGIN {exit !(p + 0 <= $(SYN_PERIOD_MAX))}' \
  || { echo "FAIL: $(1) is timed at $$period ps, above $(SYN_PERIOD_MAX) ps"; exit 1; }; \
echo "timing: clock period $$period ps in $(notdir $(1))"
endef

# ---- One unit ----------------------------------------------------------------

synth: synth-netlist
	@$(SYN_TIME_AND_REPORT)

synth-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: synth needs FLOW_HOME"; exit 1; }
	@test -n "$(SYN_F)" -a -f "$(SYN_F)" || { echo "FAIL: synth has no file list for $(SYN_TOP) (set SYN_F)"; exit 1; }
	@test -n "$(SYN_LIST)" || { echo "FAIL: synth cannot expand $(SYN_F)"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@rm -f $(SYN_TIMING) $(SYN_TIMING_HOLD)
	@echo "synth: $(SYN_TOP) from $(SYN_F), log in $(SYN_WORK)/synth.log"
	@$(SYN_FLOW) synth > $(SYN_WORK)/synth.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/synth.log; echo "FAIL: synth $(SYN_TOP)"; exit 1; }

# ---- Whole block -------------------------------------------------------------
# make synth-block SYN_TOP=stk_axi (or stk_nat)
# The block is synthesized whole with its hierarchy kept. Elaboration gives
# every instance its own module, so dv/gate/stk_gate_share.tcl first points
# identical copies at one of them. The four channels, with the decoder inside
# each, are then one module synthesized once, and so is every port unit that
# does not depend on the port's index. The netlist is timed whole.
# make synth-block-report times an existing netlist again, first building the
# flow's database from it when that is missing, and make synth-block-units
# lists its cells and area by instance. Both take SYN_WORK= to read another
# work folder.

SYN_BLOCK_TOPS      := stk_axi stk_nat
SYN_BLOCK_CORES     ?= 4
SYN_BLOCK_DEPTH     ?= 3
SYN_BLOCK_MEM_GB    ?= 14
SYN_BLOCK_MEM_WAIT  ?= 120
SYN_SHARE_TCL        = $(abspath dv/gate/stk_gate_share.tcl)
SYN_RESULTS          = $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
SYN_NETLIST_FILE     = $(SYN_RESULTS)/1_2_yosys.v
SYN_SHARE_LOG        = $(SYN_WORK)/logs/asap7/$(SYN_TOP)/base/1_1_yosys_canonicalize.log
SYN_UNITS            = $(SYN_WORK)/units.txt

# Each module below must be defined once in the netlist and instantiated the
# given number of times.
SYN_SHARED           := stk_chan:4 stk_ecc_dec:1

.PHONY: synth-block-report synth-block-units

synth-block:
	@test -n "$(filter $(SYN_TOP),$(SYN_BLOCK_TOPS))" \
	  || { echo "FAIL: synth-block takes SYN_TOP=stk_axi or stk_nat, not $(SYN_TOP)"; exit 1; }
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory synth-netlist SYN_TOP=$(SYN_TOP) SYN_CORES=$(SYN_BLOCK_CORES) \
	   SYNTH_HIERARCHICAL=1 SYNTH_CANONICALIZE_TCL=$(SYN_SHARE_TCL) || exit 1; \
	 echo "synth-block: synthesis of $(SYN_TOP) took $$(( ($$(date +%s) - start + 30) / 60 )) min"
	@$(MAKE) --no-print-directory synth-block-report SYN_TOP=$(SYN_TOP)

# The timing of a whole block is large. stk_axi took 9.9 GB with one corner
# per process, and at both corners in one process the kernel stopped it at
# 13.5 GB. It therefore first waits for SYN_BLOCK_MEM_GB of available memory,
# and fails after SYN_BLOCK_MEM_WAIT minutes.
synth-block-report: synth-block-units
	@waited=0; \
	 while avail=$$(free -g | awk '/^Mem:/ {print $$7}'); test "$$avail" -lt $(SYN_BLOCK_MEM_GB); do \
	   test $$waited -lt $(SYN_BLOCK_MEM_WAIT) \
	     || { echo "FAIL: synth-block: $$avail GB available after $$waited min, $(SYN_BLOCK_MEM_GB) GB needed"; exit 1; }; \
	   echo "synth-block: $$avail GB available, waiting for $(SYN_BLOCK_MEM_GB) GB"; \
	   sleep 60; waited=$$((waited + 1)); \
	 done
	@test -f $(SYN_RESULTS)/1_synth.odb || { \
	   echo "synth-block: no database of $(SYN_TOP), building it from $(SYN_NETLIST_FILE)"; \
	   $(SYN_FLOW) do-1_synth > $(SYN_WORK)/database.log 2>&1 \
	     || { tail -20 $(SYN_WORK)/database.log; echo "FAIL: synth-block: database of $(SYN_TOP)"; exit 1; }; }
	@$(SYN_TIME_AND_REPORT)

# make synth-block-sta times the Yosys netlist of a block at WC in OpenSTA,
# without the flow's database, in about 8 GB and 3 minutes for stk_axi. It
# reports setup only. Hold before placement is reported by synth-block-report.
SYN_STA_REPORT = $(SYN_WORK)/sta_wc.rpt

.PHONY: synth-block-sta
synth-block-sta:
	@test -f $(SYN_NETLIST_FILE) || { echo "FAIL: synth-block: no netlist $(SYN_NETLIST_FILE)"; exit 1; }
	@rm -f $(SYN_STA_REPORT)
	@start=$$(date +%s); \
	 SYN_RESULTS=$(SYN_RESULTS) SYN_TOP=$(SYN_TOP) SYN_STA_REPORT=$(SYN_STA_REPORT) \
	   sta -no_splash -exit syn/sta_block.tcl > $(SYN_WORK)/sta.log 2>&1 \
	   || { tail -20 $(SYN_WORK)/sta.log; echo "FAIL: synth-block-sta $(SYN_TOP)"; exit 1; }; \
	 echo "synth-block-sta: $(SYN_TOP) timed in $$(( ($$(date +%s) - start + 30) / 60 )) min"
	@$(call SYN_CHECK_PERIOD,$(SYN_STA_REPORT))
	@slack=$$(awk '$$1 == "corner" && $$3 == "worst_setup_slack" {print $$4}' $(SYN_STA_REPORT)); \
	 test -n "$$slack" || { echo "FAIL: synth-block-sta $(SYN_TOP): no slack in $(SYN_STA_REPORT)"; exit 1; }; \
	 echo "synth-block-sta: $(SYN_TOP) worst setup slack $$slack ps at WC (before placement)"; \
	 awk '$$1 == "pair"' $(SYN_STA_REPORT) | sort -g -k5 | head -5 | sed 's/^/synth-block-sta: /'; \
	 awk -v s="$$slack" 'BEGIN {exit !(s + 0 >= 0)}' || { echo "FAIL: synth-block-sta $(SYN_TOP): negative setup slack"; exit 1; }; \
	 echo "PASS: synth-block-sta $(SYN_TOP)"

synth-block-units:
	@test -f $(SYN_NETLIST_FILE) || { echo "FAIL: synth-block: no netlist $(SYN_NETLIST_FILE)"; exit 1; }
	@grep '^stk_gate_share: [0-9]* modules' $(SYN_SHARE_LOG) \
	   || { echo "FAIL: synth-block: no module sharing in $(SYN_SHARE_LOG)"; exit 1; }
	@for expected in $(SYN_SHARED); do \
	   unit=$${expected%:*}; \
	   counts=$$(awk -v unit=$$unit 'BEGIN {prefix = "\\" unit "$$"} \
	      $$1 == "module" && index($$2, prefix) == 1 {defined++} \
	      $$1 != "module" && index($$1, prefix) == 1 && NF > 2 {used++} \
	      END {print defined + 0, used + 0}' $(SYN_NETLIST_FILE)); \
	   set -- $$counts; \
	   echo "synth-block: $$unit defined $$1 time(s), instantiated $$2 time(s)"; \
	   test "$$1:$$2" = "1:$${expected#*:}" \
	     || { echo "FAIL: synth-block: $$unit is not one module instantiated $${expected#*:} time(s)"; exit 1; }; \
	 done
	@$(PYTHON) syn/stk_syn_units.py --depth $(SYN_BLOCK_DEPTH) $(SYN_NETLIST_FILE) \
	   $(SYN_REPORTS)/synth_stat.txt $(SYN_TOP) > $(SYN_UNITS) \
	   || { echo "FAIL: synth-block: no unit table for $(SYN_TOP)"; exit 1; }
	@sed 's/^/synth-block: /' $(SYN_UNITS)

# ---- Timing and report -------------------------------------------------------
# The netlist is timed from the flow's database, once per corner, so that one
# process holds the timing of one corner only. The
# SYN_PAIRS worst pairs of start and end unit are printed, and every pair
# found is in the report.

SYN_PAIRS ?= 20

define SYN_TIME_AND_REPORT
start=$$(date +%s); \
for corner in WC BC; do \
  name=$$(echo $$corner | tr A-Z a-z); \
  SYN_TIMING_REPORT=$(SYN_WORK)/timing_$$name.rpt SYN_NETLIST=1_synth.odb \
    $(SYN_FLOW) CORNERS=$$corner RUN_LOG_NAME_STEM=timing_$$name run RUN_SCRIPT=$(abspath syn/timing.tcl) \
    > $(SYN_WORK)/timing_$$name.log 2>&1 \
    || { tail -20 $(SYN_WORK)/timing_$$name.log; echo "FAIL: timing $(SYN_TOP) at $$corner"; exit 1; }; \
done; \
echo "synth: timing of $(SYN_TOP) took $$(( ($$(date +%s) - start + 30) / 60 )) min"; \
$(call SYN_CHECK_PERIOD,$(SYN_TIMING)); \
$(call SYN_CHECK_PERIOD,$(SYN_TIMING_HOLD)); \
cells=$$(awk '/cells$$/ && $$1 ~ /^[0-9]+$$/ {n = $$1} END {print n}' $(SYN_REPORTS)/synth_stat.txt); \
area=$$(awk '/Chip area/ {a = $$NF} END {print a}' $(SYN_REPORTS)/synth_stat.txt); \
test -n "$$cells" -a -n "$$area" || { echo "FAIL: synth $(SYN_TOP): no cell count in synth_stat.txt"; exit 1; }; \
slack=$$(awk '$$1 == "corner" && $$2 == "WC" && $$3 == "worst_setup_slack" {print $$4}' $(SYN_TIMING)); \
hold=$$(awk '$$1 == "corner" && $$2 == "BC" && $$3 == "worst_hold_slack" {print $$4}' $(SYN_TIMING_HOLD)); \
inner=$$(awk '$$1 == "corner" && $$2 == "WC" && $$3 == "register_to_register_slack" {print $$4}' $(SYN_TIMING)); \
test -n "$$slack" -a -n "$$hold" || { echo "FAIL: synth $(SYN_TOP): no slack in $(SYN_TIMING) or $(SYN_TIMING_HOLD)"; exit 1; }; \
echo "synth: $(SYN_TOP) cells $$cells, area $$area um^2"; \
echo "synth: $(SYN_TOP) worst setup slack $$slack ps at WC, worst hold slack $$hold ps at BC (before placement)"; \
if test -n "$$inner"; then echo "synth: $(SYN_TOP) worst register-to-register setup slack $$inner ps at WC"; \
else echo "synth: $(SYN_TOP) has no register-to-register path"; fi; \
awk '$$1 == "endpoint" {printf "synth: $(SYN_TOP)   endpoints in %-32s slack %s ps\n", $$2, $$4}' $(SYN_TIMING); \
grep '^pairs ' $(SYN_TIMING) | sed 's/^/synth: $(SYN_TOP) /' \
  || { echo "FAIL: synth $(SYN_TOP): no start and end unit pairs in $(SYN_TIMING)"; exit 1; }; \
awk '$$1 == "pair" && n++ < $(SYN_PAIRS) {printf "synth: $(SYN_TOP)   from %-36s to %-36s slack %s ps\n", $$2, $$3, $$5}' $(SYN_TIMING); \
echo "synth: ten worst paths in $(SYN_TIMING)"; \
awk -v s="$$slack" 'BEGIN {exit !(s + 0 >= 0)}' || { echo "FAIL: synth $(SYN_TOP): negative setup slack"; exit 1; }; \
echo "PASS: synth $(SYN_TOP)"
endef
