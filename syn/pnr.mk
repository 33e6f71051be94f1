# ============================================================================
# pnr.mk
# Place and route of one unit and its gate-level reset check
# ============================================================================

# make pnr SYN_TOP=<module> [SYN_F=<file list>]
# The unit goes from the synthesis of make synth through floorplan, placement,
# clock tree, global and detailed route and finish, from the same config.mk and
# constraint.sdc. The routed design passes when every net is routed, the router
# leaves no DRC violation, setup and hold slack are not negative at either
# corner with extracted parasitics and propagated clocks, and make gate passes.
# Units without a file list of their own name their sources below.

PNR_SOURCES_stk_init  := rtl/common/stk_pkg.sv rtl/init/stk_init.sv
PNR_SOURCES_stk_ref   := rtl/common/stk_pkg.sv rtl/ref/stk_ref.sv
PNR_SOURCES_stk_power := rtl/common/stk_pkg.sv rtl/ref/stk_power.sv
PNR_SOURCES_stk_elog  := rtl/common/stk_pkg.sv rtl/common/stk_fifo.sv rtl/scrub/stk_elog.sv
PNR_SOURCES_stk_scrub := rtl/common/stk_pkg.sv rtl/common/stk_fifo.sv rtl/common/stk_find_first.sv \
                         rtl/common/stk_rr_arb.sv rtl/scrub/stk_elog_queue.sv rtl/scrub/stk_elog_arb.sv \
                         rtl/scrub/stk_elog.sv rtl/scrub/stk_scrub.sv
PNR_SOURCES_stk_rmw   := rtl/common/stk_pkg.sv rtl/ecc/stk_ecc_pkg.sv rtl/common/stk_ram_1r1w.sv \
                         rtl/ecc/stk_ecc_enc.sv rtl/rmw/stk_rmw.sv
PNR_SOURCES_stk_chan_rsp   := rtl/common/stk_pkg.sv rtl/common/stk_ram_1r1w.sv rtl/chan/stk_chan_rsp.sv
PNR_SOURCES_stk_poison_rec := rtl/common/stk_pkg.sv rtl/common/stk_fifo.sv rtl/chan/stk_poison_rec.sv
PNR_SOURCES_stk_xbar       := rtl/common/stk_pkg.sv rtl/common/stk_rr_arb.sv rtl/core/stk_xbar.sv
PNR_SOURCES_stk_core_wsel  := rtl/common/stk_pkg.sv rtl/core/stk_core_wsel.sv

# Units with a file list of their own. The decoder stages and the register
# groups are laid out as separate units from the lists of their parents.
# stk_regs_cnt holds eight identical tenant banks beside its event adders,
# latency binning and read select, so the bank stk_regs_cnt_tenant stands
# for it. The group itself is synthesized whole from the same list. Likewise
# the correction stage stk_ecc_correct holds one stk_ecc_forney per data lane,
# so one lane stands for its 64.
PNR_ECC_UNITS  := stk_ecc_syndrome stk_ecc_erasure stk_ecc_init stk_ecc_bm_stage \
                  stk_ecc_chien stk_ecc_correct stk_ecc_forney
PNR_REGS_UNITS := stk_regs_timing stk_regs_map stk_regs_qos stk_regs_ecc stk_regs_err \
                  stk_regs_cnt_tenant stk_regs_conflict
PNR_PORT_UNITS := stk_port_tq stk_port_release stk_port_txq

SYN_F_stk_bank  := rtl/bank/stk_bank.f
SYN_F_stk_sched := syn/stk_sched_pnr.f
SYN_F_stk_qos   := rtl/qos/stk_qos.f
SYN_F_stk_amap  := rtl/amap/stk_amap.f
$(foreach unit,$(PNR_ECC_UNITS),$(eval SYN_F_$(unit) := rtl/ecc/stk_ecc.f))
$(foreach unit,$(PNR_REGS_UNITS),$(eval SYN_F_$(unit) := rtl/regs/stk_regs.f))
SYN_F_stk_regs_cnt := rtl/regs/stk_regs.f
$(foreach unit,$(PNR_PORT_UNITS),$(eval SYN_F_$(unit) := syn/stk_port_pnr.f))

# ---- Reduced configurations --------------------------------------------------
# Units past about 50,000 cells are synthesized and laid out from the same RTL
# at the queue and tracker depths of syn/stk_pnr_pkg.sv (queue_depth 16,
# rd_outstanding 32, wr_outstanding 16). The override is exported to the flow
# as VERILOG_TOP_PARAMS for make synth and make pnr of the unit alike, so that
# both share one netlist in build/syn/<unit>. A run at full size sets
# VERILOG_TOP_PARAMS= and its own SYN_F on the command line.
PNR_PARAMS_stk_sched        := CFG stk_pnr_pkg::STK_CFG_PNR

# The decoder has four Berlekamp-Massey stages of two slots each. The last
# (FIRST_SLOT 6) carries the most locator multipliers, so it stands for all.
PNR_PARAMS_stk_ecc_bm_stage := FIRST_SLOT 6

# The refresh-management unit is synthesized and laid out at one channel
# (STK_CFG_RFM_PNR), because its four channels, each with sixteen activation
# counts and a tracking table per bank, may pass 40,000 cells. The register
# block and the tenant counts keep their full tenant count, so the run holds
# every module of the unit. A full-size run sets VERILOG_TOP_PARAMS= and
# SYN_F=rtl/stk_rfm.f on the command line. make synth SYN_TOP=stk_rfm_regs
# (or stk_rfm_cnt) synthesizes either group alone at full size.
SYN_F_stk_rfm      := syn/stk_rfm_pnr.f
PNR_PARAMS_stk_rfm := CFG stk_pnr_pkg::STK_CFG_RFM_PNR
SYN_F_stk_rfm_regs := rtl/rfm/stk_rfm.f
SYN_F_stk_rfm_cnt  := rtl/rfm/stk_rfm.f

# ---- Host ports ----------------------------------------------------------------
# The ports are synthesized at two channels and eight read and eight write
# trackers (STK_CFG_AXI_PORT_PNR, STK_CFG_NAT_PORT_PNR). Two channels halve
# the tenant queues and keep a queue per channel and tenant. One channel does
# not elaborate, and fewer trackers put the write and response buffers into
# flops, which adds cells. num_tenants is kept because the port sizes its
# queues and counts by NUM_TENANTS. stk_port_nat (37,110 cells) is laid out
# whole, with its front end, split, map, queues, buffers and their
# register-file macros. stk_port_axi comes to 70,156 cells, and its address
# map, R FIFO, AR tracker queue and write merge do not shrink with any
# configuration field, so it is laid out unit by unit: stk_amap,
# stk_port_tq, stk_port_txq and stk_port_release above, and the logic around
# them as stk_port_axi_rest below. A full-size run sets VERILOG_TOP_PARAMS=
# and SYN_F=rtl/port/<port>.f on the command line.
SYN_F_stk_port_axi      := syn/stk_port_pnr.f
SYN_F_stk_port_nat      := syn/stk_port_nat_pnr.f
PNR_PARAMS_stk_port_axi := CFG stk_pnr_pkg::STK_CFG_AXI_PORT_PNR
PNR_PARAMS_stk_port_nat := CFG stk_pnr_pkg::STK_CFG_NAT_PORT_PNR

# Units of stk_port_axi, with the parameters of their instances in the port
# at STK_CFG_AXI_PORT_PNR, so that with stk_amap and stk_port_axi_rest they
# make up one port. The AR tracker queue holds one entry per read tracker.
PNR_PARAMS_stk_port_tq      := CFG stk_pnr_pkg::STK_CFG_AXI_PORT_PNR
PNR_PARAMS_stk_port_txq     := N 8
PNR_PARAMS_stk_port_release := CFG stk_pnr_pkg::STK_CFG_AXI_PORT_PNR

# ---- Logic beside laid-out units ----------------------------------------------
# stk_regs_cnt_rest, stk_chan_rest and stk_port_axi_rest (syn/) wrap their
# parents, and syn/stk_rest.tcl removes the units named here after
# elaboration, so that the pins of those units become ports and only the
# logic around them is laid out. Outputs that are only wires from inputs are
# dropped with them. stk_chan keeps its own registers, the PHY
# boundary, the command steering and the read path of stk_chan_rd around the
# decoder. stk_port_axi keeps the split, the AW queue, the write merge, the
# write and response buffers with their 25 macros and the write responses.
SYN_F_stk_regs_cnt_rest          := syn/stk_regs_cnt_rest.f
SYN_F_stk_chan_rest              := syn/stk_chan_rest.f
SYN_F_stk_port_axi_rest          := syn/stk_port_axi_rest.f
PNR_REST_UNITS_stk_regs_cnt_rest := stk_regs_cnt_tenant
PNR_REST_UNITS_stk_chan_rest     := stk_bank stk_ref stk_power stk_sched stk_rmw \
                                    stk_poison_rec stk_chan_rsp stk_ecc_dec
PNR_REST_UNITS_stk_port_axi_rest := stk_amap stk_port_tq stk_port_txq stk_port_release
PNR_PARAMS_stk_port_axi_rest     := CFG stk_pnr_pkg::STK_CFG_AXI_PORT_PNR
ifneq ($(PNR_REST_UNITS_$(SYN_TOP)),)
export PNR_REST_UNITS         := $(PNR_REST_UNITS_$(SYN_TOP))
export SYNTH_CANONICALIZE_TCL := $(abspath syn/stk_rest.tcl)
endif

PNR_PARAMS = $(PNR_PARAMS_$(SYN_TOP))
ifneq ($(PNR_PARAMS_$(SYN_TOP)),)
export VERILOG_TOP_PARAMS ?= $(PNR_PARAMS_$(SYN_TOP))
endif

# Units whose port count, not their cells, sets the die size take a lower
# core utilization, so that every pin finds a place on the die edge.
PNR_UTIL_stk_xbar      := 5
PNR_UTIL_stk_core_wsel := 5

# Ports and pin counts of the layout tops of the logic beside laid-out units
# (stk_port_axi_rest has 7,515 port bits)
PNR_UTIL_stk_regs_cnt_rest := 20
PNR_UTIL_stk_chan_rest     := 12
PNR_UTIL_stk_port_axi_rest := 6

# stk_chan_rest keeps 5,448 port bits once its feedthroughs are dropped. At
# the placer's default spacing of two tracks they need a die of about 200 um,
# over which the clock tree arrives 360 to 420 ps late at WC, and about 1,600
# registers loaded straight from inputs (139 ps minimum input delay from an
# ideal launch clock) then miss hold by up to 300 ps. Its pins are therefore
# placed one track apart, which halves the die edge they need and lets the
# die shrink to 100 um at 12 %, where the clock arrives 210 to 260 ps late.
# Its repair after clock-tree synthesis still inserts about 5,700 hold
# buffers, 48 % of the instances, so its limit is raised to 60 %.
PNR_PIN_TRACKS_stk_chan_rest   := 1
PNR_HOLD_BUFFERS_stk_chan_rest := 60

# The write ports of the stk_rmw buffers take 1,089 data bits straight from
# unit inputs, whose minimum input delay (139 ps) counts from an ideal launch
# clock, while the macros' write clock arrives about 250 ps late at BC and
# holds its data for 50 ps more. Each pin needs about 135 ps of hold buffers,
# about 10,000 in all, so its repair after clock-tree synthesis may insert
# buffers up to 80 % of the instances (syn/pnr_cts.tcl) instead of the flow's
# 20 %. The limit applies to that step only.
PNR_HOLD_BUFFERS_stk_rmw := 80

# stk_port_nat has the same cause on the write-data pins of its response
# buffer macros, which take the read lines straight from unit inputs. Its
# first attempt stopped in clock-tree synthesis after 8,923 hold buffers at
# the flow's limit with -158 ps left on those pins.
PNR_HOLD_BUFFERS_stk_port_nat := 80

PNR_SOURCES        = $(PNR_SOURCES_$(SYN_TOP))
PNR_UTIL           = $(PNR_UTIL_$(SYN_TOP))
PNR_HOLD_BUFFERS   = $(PNR_HOLD_BUFFERS_$(SYN_TOP))
PNR_PIN_TRACKS     = $(PNR_PIN_TRACKS_$(SYN_TOP))
PNR_F              = $(or $(SYN_F),$(if $(PNR_SOURCES),$(SYN_WORK)/sources.f))
PNR_RESULTS        = $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
PNR_LOGS           = $(SYN_WORK)/logs/asap7/$(SYN_TOP)/base
PNR_REPORT         = $(SYN_WORK)/pnr.rpt
PNR_DRC            = $(SYN_REPORTS)/5_route_drc.rpt
GATE_NETLIST      ?= $(PNR_RESULTS)/6_final.v
GATE_WORK          = $(abspath $(BUILD)/gate/$(SYN_TOP))
GATE_SEED         ?= 1
GATE_CELLS         = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                     $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v \
                     dv/ram/stk_regfile_model.sv $(wildcard dv/ram/fakeregfile_*.sv)
IVERILOG          ?= iverilog
VVP               ?= vvp

.PHONY: pnr pnr-layout pnr-report gate

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: pnr needs FLOW_HOME"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@if test -n "$(PNR_SOURCES)" -a -z "$(SYN_F)"; then \
	  printf '%s\n' $(PNR_SOURCES) > $(SYN_WORK)/sources.f; fi
	@test -n "$(PNR_F)" -a -f "$(PNR_F)" || { echo "FAIL: pnr has no file list for $(SYN_TOP) (set SYN_F)"; exit 1; }
	@$(MAKE) --no-print-directory pnr-layout SYN_TOP=$(SYN_TOP) SYN_F=$(PNR_F)
	@$(MAKE) --no-print-directory pnr-report SYN_TOP=$(SYN_TOP) SYN_F=$(PNR_F)
	@$(MAKE) --no-print-directory gate SYN_TOP=$(SYN_TOP) SYN_F=$(PNR_F)

# ---- Layout --------------------------------------------------------------------

pnr-layout: synth-netlist
	@echo "pnr: layout of $(SYN_TOP), $$(free -g | awk '/^Mem:/ {print $$7}') GB available, log in $(SYN_WORK)/pnr.log"
	@start=$$(date +%s); \
	 $(SYN_FLOW) $(if $(PNR_UTIL),CORE_UTILIZATION=$(PNR_UTIL)) \
	   $(if $(PNR_HOLD_BUFFERS),PRE_CTS_TCL=$(abspath syn/pnr_cts.tcl) PNR_HOLD_BUFFERS=$(PNR_HOLD_BUFFERS)) \
	   $(if $(PNR_PIN_TRACKS),PLACE_PINS_ARGS="-min_distance $(PNR_PIN_TRACKS) -min_distance_in_tracks") \
	   finish > $(SYN_WORK)/pnr.log 2>&1 \
	   || { tail -20 $(SYN_WORK)/pnr.log; echo "FAIL: pnr $(SYN_TOP) layout"; exit 1; }; \
	 echo "pnr: $(SYN_TOP) layout took $$(( ($$(date +%s) - start + 30) / 60 )) min"

# ---- Checks --------------------------------------------------------------------
# The router writes one "violation type" line per DRC marker in its report,
# and its log ends with the count of the last iteration.

pnr-report:
	@rm -f $(PNR_REPORT)
	@PNR_REPORT=$(PNR_REPORT) $(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/pnr.tcl) \
	  > $(SYN_WORK)/pnr_timing.log 2>&1 \
	  || { tail -20 $(SYN_WORK)/pnr_timing.log; echo "FAIL: pnr $(SYN_TOP) timing"; exit 1; }
	@test -f $(PNR_REPORT) || { tail -20 $(SYN_WORK)/pnr_timing.log; echo "FAIL: pnr $(SYN_TOP): no $(PNR_REPORT)"; exit 1; }
	@test -f $(PNR_DRC) || { echo "FAIL: pnr $(SYN_TOP): no router DRC report $(PNR_DRC)"; exit 1; }
	@field() { awk -v k="$$1" -v c="$$2" '($$1 == k && NF == 2) || ($$1 == "corner" && $$2 == c && $$3 == k) \
	           {print $$NF}' $(PNR_REPORT); }; \
	 cells=$$(field cells); area=$$(field cell_area); die=$$(field die_area); \
	 unrouted=$$(field unrouted_nets); \
	 setup_wc=$$(field worst_setup_slack WC); hold_bc=$$(field worst_hold_slack BC); \
	 setup_bc=$$(field worst_setup_slack BC); hold_wc=$$(field worst_hold_slack WC); \
	 drc=$$(grep -c '^ *violation type' $(PNR_DRC) || true); \
	 drc_log=$$(awk '/Number of violations =/ {n = $$NF} END {sub(/[.]$$/, "", n); print n}' $(PNR_LOGS)/5_2_route.log); \
	 for value in "$$cells" "$$area" "$$die" "$$unrouted" "$$setup_wc" "$$hold_bc" "$$setup_bc" "$$hold_wc" "$$drc_log"; do \
	   test -n "$$value" || { echo "FAIL: pnr $(SYN_TOP): figure missing from $(PNR_REPORT) or the route log"; exit 1; }; \
	 done; \
	 echo "pnr: $(SYN_TOP) cells $$cells, cell area $$area um^2, die $$die um^2"; \
	 echo "pnr: $(SYN_TOP) worst setup slack $$setup_wc ps at WC ($$setup_bc ps at BC)"; \
	 echo "pnr: $(SYN_TOP) worst hold slack $$hold_bc ps at BC ($$hold_wc ps at WC)"; \
	 echo "pnr: $(SYN_TOP) unrouted nets $$unrouted, router DRC violations $$drc in the report, $$drc_log in the log"; \
	 echo "pnr: reports $(PNR_REPORT), $(PNR_DRC), logs in $(PNR_LOGS)"; \
	 status=0; \
	 test "$$unrouted" = 0 || { echo "FAIL: pnr $(SYN_TOP): $$unrouted unrouted nets"; status=1; }; \
	 test "$$drc" = 0 -a "$$drc_log" = 0 || { echo "FAIL: pnr $(SYN_TOP): router DRC violations"; status=1; }; \
	 for slack in "$$setup_wc" "$$hold_bc" "$$setup_bc" "$$hold_wc"; do \
	   awk -v s="$$slack" 'BEGIN {exit !(s + 0 >= 0)}' || { echo "FAIL: pnr $(SYN_TOP): negative slack $$slack ps"; status=1; }; \
	 done; \
	 test $$status = 0 || exit 1; \
	 echo "PASS: pnr $(SYN_TOP) layout"

# ---- Gate-level reset check ----------------------------------------------------
# make gate SYN_TOP=<module> [GATE_NETLIST=<netlist>] [GATE_SEED=<seed>]
# The routed netlist runs in Icarus from X through reset with the platform's
# cell models and the register-file models of dv/ram. dv/gate/stk_gate_tb.py
# reads the ports from the netlist and holds the expected reset values, the
# data outputs that may stay unknown while their valid is low and the input
# rules of the random phase, whose seed is GATE_SEED.

gate:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: gate needs FLOW_HOME"; exit 1; }
	@test -f "$(GATE_NETLIST)" || { echo "FAIL: gate: no netlist $(GATE_NETLIST) (run make pnr)"; exit 1; }
	@test -n "$(PNR_F)" -a -f "$(PNR_F)" || { echo "FAIL: gate has no file list for $(SYN_TOP) (set SYN_F)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@$(PYTHON) dv/gate/stk_gate_tb.py --netlist $(GATE_NETLIST) --top $(SYN_TOP) \
	  --sources $(PNR_F) --seed $(GATE_SEED) --out $(GATE_WORK)/stk_gate_tb.sv
	@$(IVERILOG) -g2012 -o $(GATE_WORK)/sim -s stk_gate_tb $(GATE_WORK)/stk_gate_tb.sv \
	  $(GATE_NETLIST) $(GATE_CELLS) > $(GATE_WORK)/build.log 2>&1 \
	  || { tail -20 $(GATE_WORK)/build.log; echo "FAIL: gate $(SYN_TOP) build"; exit 1; }
	@$(VVP) -n $(GATE_WORK)/sim > $(GATE_WORK)/sim.log 2>&1 \
	  || { tail -20 $(GATE_WORK)/sim.log; echo "FAIL: gate $(SYN_TOP) simulation"; exit 1; }
	@grep '^gate:' $(GATE_WORK)/sim.log || true
	@grep -q '^PASS: gate $(SYN_TOP)$$' $(GATE_WORK)/sim.log \
	  || { echo "FAIL: gate $(SYN_TOP) (see $(GATE_WORK)/sim.log)"; exit 1; }
	@echo "PASS: gate $(SYN_TOP)"
