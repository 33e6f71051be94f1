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

# The token buckets depend on num_channels alone, which is 4 at STK_CFG_AXI
# and at STK_CFG_NAT, so the layout at the default stands for both builds.
SYN_F_stk_qos_tokens := rtl/qos/stk_qos.f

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
# counts and a tracking table per bank, synthesize to about 140,000 cells
# (about 32,000 a channel). The register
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
# stk_regs_cnt_rest, stk_chan_rest, stk_port_axi_rest, stk_ecc_dec_rest and
# stk_regs_rest (syn/) wrap their parents, and syn/stk_rest.tcl removes the
# units named here after elaboration, so that the pins of those units become
# ports and only the logic around them is laid out. Outputs that are only
# wires from inputs are dropped with them. stk_chan keeps its own registers,
# the PHY boundary, the command steering and the read path of stk_chan_rd
# around the decoder. stk_port_axi keeps the split, the AW queue, the write
# merge, the write and response buffers with their 25 macros and the write
# responses. stk_ecc_dec keeps the valid, tag and data delay beside its
# stages, with the tag that stk_chan_rd gives it (the read tag with its
# missing and record flags), the same in both builds. stk_regs (at
# STK_CFG_AXI) keeps the APB decode, the access rules and write enables, the
# init and interrupt registers, the status and the read select. stk_regs_cnt
# is removed whole, because it is laid out as stk_regs_cnt_tenant and
# stk_regs_cnt_rest.
SYN_F_stk_regs_cnt_rest          := syn/stk_regs_cnt_rest.f
SYN_F_stk_chan_rest              := syn/stk_chan_rest.f
SYN_F_stk_port_axi_rest          := syn/stk_port_axi_rest.f
SYN_F_stk_ecc_dec_rest           := syn/stk_ecc_dec_rest.f
SYN_F_stk_regs_rest              := syn/stk_regs_rest.f
PNR_REST_UNITS_stk_regs_cnt_rest := stk_regs_cnt_tenant
PNR_REST_UNITS_stk_chan_rest     := stk_bank stk_ref stk_power stk_sched stk_rmw \
                                    stk_poison_rec stk_chan_rsp stk_ecc_dec
PNR_REST_UNITS_stk_port_axi_rest := stk_amap stk_port_tq stk_port_txq stk_port_release
PNR_REST_UNITS_stk_ecc_dec_rest  := stk_ecc_syndrome stk_ecc_erasure stk_ecc_init \
                                    stk_ecc_bm_stage stk_ecc_chien stk_ecc_correct
PNR_REST_UNITS_stk_regs_rest     := stk_regs_timing stk_regs_map stk_regs_conflict stk_regs_qos \
                                    stk_regs_err stk_regs_cnt stk_regs_ecc
PNR_PARAMS_stk_port_axi_rest     := CFG stk_pnr_pkg::STK_CFG_AXI_PORT_PNR

# ---- Layout variants ---------------------------------------------------------
# make pnr SYN_TOP=<module> PNR_VARIANT=<name> lays out the unit at another
# configuration, from the same sources, in build/syn/<module>_<name> and
# build/gate/<module>_<name>. The per-unit settings (PNR_PARAMS_,
# PNR_UTIL_, PNR_HOLD_BUFFERS_, PNR_PIN_TRACKS_, PNR_REST_UNITS_) are then
# read under <module>_<name>, and a variant must give its parameters.
# The nat variants are the units whose size follows num_ports, at the eight
# ports of stk_nat.
PNR_KEY = $(SYN_TOP)$(PNR_VARIANT:%=_%)

PNR_PARAMS_stk_xbar_nat     := CFG stk_pkg::STK_CFG_NAT
PNR_PARAMS_stk_qos_nat      := CFG stk_pkg::STK_CFG_NAT
PNR_PARAMS_stk_chan_rsp_nat := CFG stk_pkg::STK_CFG_NAT

ifneq ($(PNR_VARIANT),)
ifeq ($(PNR_PARAMS_$(PNR_KEY)),)
$(error PNR_VARIANT $(PNR_VARIANT) of $(SYN_TOP) has no PNR_PARAMS_$(PNR_KEY))
endif
endif

ifneq ($(PNR_REST_UNITS_$(PNR_KEY)),)
export PNR_REST_UNITS         := $(PNR_REST_UNITS_$(PNR_KEY))
export SYNTH_CANONICALIZE_TCL := $(abspath syn/stk_rest.tcl)
endif

PNR_PARAMS = $(PNR_PARAMS_$(PNR_KEY))
ifneq ($(PNR_PARAMS_$(PNR_KEY)),)
export VERILOG_TOP_PARAMS ?= $(PNR_PARAMS_$(PNR_KEY))
endif

# Units whose port count, not their cells, sets the die size take a lower
# core utilization, so that every pin finds a place on the die edge.
PNR_UTIL_stk_xbar      := 5
PNR_UTIL_stk_core_wsel := 5

# Ports and pin counts of the layout tops of the logic beside laid-out units
# (stk_port_axi_rest has 7,515 port bits, stk_regs_rest 2,143 and
# stk_ecc_dec_rest 1,810)
PNR_UTIL_stk_regs_cnt_rest := 20
PNR_UTIL_stk_chan_rest     := 12
PNR_UTIL_stk_port_axi_rest := 6
PNR_UTIL_stk_ecc_dec_rest  := 30
PNR_UTIL_stk_regs_rest     := 20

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

# At eight ports stk_xbar has 6,314 port bits and 1,383 um^2 of cells, and
# stk_qos has 3,397 port bits and 2,240 um^2. At the placer's two tracks the
# pins of stk_xbar would need a die of about 210 um (3 %), whose long wires
# cost setup slack and route time, so both place their pins one track apart
# on dies of about 130 um (8 %) and 95 um (25 %). The first layout of
# stk_xbar at eight ports was stopped by the kernel for memory in detailed
# route, at 10.9 GB beside other layouts, so it needs about 11 GB free.
PNR_UTIL_stk_xbar_nat       := 8
PNR_PIN_TRACKS_stk_xbar_nat := 1
PNR_UTIL_stk_qos_nat        := 25
PNR_PIN_TRACKS_stk_qos_nat  := 1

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

# stk_ecc_dec_rest loads 1,037 input bits (the raw data and the tag) straight
# into its first delay stage. Its first attempt stopped in clock-tree
# synthesis at the flow's limit, after 1,467 hold buffers with -2.3 ps left
# on those registers. At 40 % it inserts 1,521.
PNR_HOLD_BUFFERS_stk_ecc_dec_rest := 40

PNR_SOURCES        = $(PNR_SOURCES_$(SYN_TOP))
PNR_UTIL           = $(PNR_UTIL_$(PNR_KEY))
PNR_HOLD_BUFFERS   = $(PNR_HOLD_BUFFERS_$(PNR_KEY))
PNR_PIN_TRACKS     = $(PNR_PIN_TRACKS_$(PNR_KEY))
PNR_F              = $(or $(SYN_F),$(if $(PNR_SOURCES),$(SYN_WORK)/sources.f))
PNR_RESULTS        = $(SYN_WORK)/results/asap7/$(SYN_TOP)/base
PNR_LOGS           = $(SYN_WORK)/logs/asap7/$(SYN_TOP)/base
PNR_REPORT         = $(SYN_WORK)/pnr.rpt
PNR_DRC            = $(SYN_REPORTS)/5_route_drc.rpt
GATE_NETLIST      ?= $(PNR_RESULTS)/6_final.v
GATE_WORK          = $(abspath $(BUILD)/gate/$(PNR_KEY))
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
	@$(call SYN_CHECK_PERIOD,$(PNR_REPORT))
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

# ---- Gate-level comparison -------------------------------------------------------
# make gate SYN_TOP=<module> [GATE_NETLIST=<netlist>] [GATE_SEED=<seed>]
# dv/gate/stk_gate_rtl.tcl writes the unit's RTL, read as the synthesis flow
# reads it, as one word-level module <unit>_rtl, and the netlist's top is
# renamed <unit>_gate. dv/gate/stk_gate_tb.sv runs both in Icarus from X
# through the same reset and random inputs, with the platform's cell files
# and the register-file models of dv/ram on both sides, and compares every
# output bit in every cycle. A unit with an include under dv/gate/rules keeps
# its input rules. GATE_RTL_LIST replaces the RTL file list (make
# gate-faults), and GATE_RUN is put in front of the Yosys, Icarus and vvp
# steps (make gate-top-x runs them under a memory limit).

GATE_RULES          = $(wildcard dv/gate/rules/$(SYN_TOP).svh)
GATE_RTL_LIST      ?=
GATE_RESET_CYCLES  ?= 5
GATE_IDLE_CYCLES   ?= 20
GATE_RANDOM_CYCLES ?= 500
GATE_RUN           ?=
GATE_MACRO_LIBS     = $(foreach m,$(SYN_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

gate:
	@test -n "$(FLOW_HOME)" || { echo "FAIL: gate needs FLOW_HOME"; exit 1; }
	@test -f "$(GATE_NETLIST)" || { echo "FAIL: gate: no netlist $(GATE_NETLIST) (run make pnr)"; exit 1; }
	@mkdir -p $(GATE_WORK) $(SYN_WORK)
	@if test -n "$(PNR_SOURCES)" -a -z "$(SYN_F)"; then \
	  printf '%s\n' $(PNR_SOURCES) > $(SYN_WORK)/sources.f; fi
	@test -n "$(PNR_F)" -a -f "$(PNR_F)" || { echo "FAIL: gate has no file list for $(SYN_TOP) (set SYN_F)"; exit 1; }
	@if test -n "$(GATE_RTL_LIST)"; then cp $(GATE_RTL_LIST) $(GATE_WORK)/rtl.f; else \
	  { echo rtl/common/stk_pkg.sv; $(FLIST) $(PNR_F); echo rtl/common/stk_ram_tiles.sv; } \
	    | awk '!seen[$$0]++' > $(GATE_WORK)/rtl.f; fi
	@GATE_TOP=$(SYN_TOP) GATE_FILES="$$(cat $(GATE_WORK)/rtl.f)" GATE_OUT=$(GATE_WORK)/rtl.v \
	  GATE_MACRO_LIBS="$(GATE_MACRO_LIBS)" GATE_REST_TCL=$(abspath syn/stk_rest.tcl) \
	  VERILOG_TOP_PARAMS="$(VERILOG_TOP_PARAMS)" PNR_REST_UNITS="$(PNR_REST_UNITS_$(PNR_KEY))" \
	  $(GATE_RUN) $(YOSYS) -q -l $(GATE_WORK)/rtl.log -c dv/gate/stk_gate_rtl.tcl > /dev/null \
	  || { tail -20 $(GATE_WORK)/rtl.log; echo "FAIL: gate $(SYN_TOP) RTL"; exit 1; }
	@grep '^stk_gate_rtl:' $(GATE_WORK)/rtl.log
	@sed 's/^module $(SYN_TOP)\( *\)(/module $(SYN_TOP)_gate\1(/' $(GATE_NETLIST) > $(GATE_WORK)/gate.v
	@test "$$(grep -c '^module $(SYN_TOP)_gate *(' $(GATE_WORK)/gate.v)" = 1 \
	  || { echo "FAIL: gate: no module $(SYN_TOP) in $(GATE_NETLIST)"; exit 1; }
	@$(PYTHON) dv/gate/stk_gate_ports.py $(SYN_TOP) $(GATE_WORK)/rtl.v $(GATE_WORK)/gate.v \
	  $(GATE_WORK)/stk_gate_ports.svh
	@rm -f $(GATE_WORK)/stk_gate_rules.svh
	@$(if $(GATE_RULES),cp $(GATE_RULES) $(GATE_WORK)/stk_gate_rules.svh)
	@$(GATE_RUN) $(IVERILOG) -g2012 -I$(GATE_WORK) $(if $(GATE_RULES),-DSTK_GATE_RULES) \
	  -o $(GATE_WORK)/sim -s stk_gate_tb dv/gate/stk_gate_tb.sv $(GATE_WORK)/rtl.v $(GATE_WORK)/gate.v \
	  $(GATE_CELLS) > $(GATE_WORK)/build.log 2>&1 \
	  || { tail -20 $(GATE_WORK)/build.log; echo "FAIL: gate $(SYN_TOP) build"; exit 1; }
	@$(GATE_RUN) $(VVP) -n $(GATE_WORK)/sim +seed=$(GATE_SEED) +reset_cycles=$(GATE_RESET_CYCLES) \
	  +idle_cycles=$(GATE_IDLE_CYCLES) +random_cycles=$(GATE_RANDOM_CYCLES) > $(GATE_WORK)/sim.log 2>&1 \
	  || { tail -20 $(GATE_WORK)/sim.log; echo "FAIL: gate $(SYN_TOP) simulation"; exit 1; }
	@grep '^gate:' $(GATE_WORK)/sim.log | head -40 || true
	@grep -q '^PASS: gate $(SYN_TOP)$$' $(GATE_WORK)/sim.log \
	  || { echo "FAIL: gate $(SYN_TOP) (see $(GATE_WORK)/sim.log)"; exit 1; }
	@echo "PASS: gate $(SYN_TOP) ($(notdir $(GATE_NETLIST)))"

# ---- Planted faults ----------------------------------------------------------------
# make gate-faults SYN_TOP=<module> [GATE_NETLIST=<netlist>] runs make gate on
# the unit as it is, which must pass, and then once for every row of the unit
# in dv/gate/faults.tsv, each on an edited copy of the netlist or the RTL,
# and every copy must fail in the comparison. A row is one of:
#   flop_reset     the flop instance <target> has its RESETN tied high
#   output_invert  the output bit <target> is inverted at the netlist top
#   rtl_reset      line <line> of the RTL file <target> has <old> replaced
#                  by <new>, the netlist unchanged

GATE_FAULTS     := dv/gate/faults.tsv
GATE_FAULT_WORK  = $(abspath $(BUILD)/gate_faults/$(PNR_KEY))

.PHONY: gate-faults

gate-faults:
	@test -f "$(GATE_NETLIST)" || { echo "FAIL: gate-faults: no netlist $(GATE_NETLIST)"; exit 1; }
	@test -n "$$(awk -F'\t' -v unit=$(SYN_TOP) 'NR > 1 && $$2 == unit' $(GATE_FAULTS))" \
	  || { echo "FAIL: gate-faults: no row for $(SYN_TOP) in $(GATE_FAULTS)"; exit 1; }
	@rm -rf $(GATE_FAULT_WORK)
	@$(MAKE) --no-print-directory gate SYN_TOP=$(SYN_TOP) GATE_NETLIST=$(GATE_NETLIST) \
	  GATE_WORK=$(GATE_FAULT_WORK)/clean > /dev/null \
	  || { echo "FAIL: gate-faults: $(SYN_TOP) fails without a fault (see $(GATE_FAULT_WORK)/clean)"; exit 1; }
	@echo "gate-faults: $(SYN_TOP) passes without a fault"
	@status=0; \
	 while IFS=$$'\t' read -r id unit kind target line old new; do \
	   test "$$unit" = $(SYN_TOP) || continue; \
	   dir=$(GATE_FAULT_WORK)/$$id; mkdir -p $$dir; \
	   netlist=$(GATE_NETLIST); list=; \
	   case $$kind in \
	   flop_reset) \
	     netlist=$$dir/netlist.v; \
	     inst="\\$$target" awk 'BEGIN {inst = ENVIRON["inst"]} index($$0, " " inst " ") {inside = 1} \
	       inside && sub(/[.]RESETN[(][^)]*[)]/, ".RESETN(1'"'"'b1)") {edits++} \
	       inside && /[)];/ {inside = 0} {print} END {print edits + 0 > "/dev/stderr"}' \
	       $(GATE_NETLIST) > $$netlist 2> $$dir/edits;; \
	   output_invert) \
	     netlist=$$dir/netlist.v; \
	     awk -v port="$$target" -v top=$(SYN_TOP) 'BEGIN {pin = "(" port ")"; lhs = "assign " port " ="} \
	       $$1 == "module" && index($$2, top) == 1 {inside = 1; header = 1} \
	       header && /[)];/ {print; print "  wire stk_gate_fault;"; header = 0; next} \
	       inside && (n = index($$0, pin)) {$$0 = substr($$0, 1, n) "stk_gate_fault" substr($$0, n + length(pin) - 1); edits++} \
	       inside && (n = index($$0, lhs)) {$$0 = substr($$0, 1, n + 6) "stk_gate_fault =" substr($$0, n + length(lhs)); edits++} \
	       inside && $$1 == "endmodule" {print "  assign " port " = ~stk_gate_fault;"; inside = 0} \
	       {print} END {print edits + 0 > "/dev/stderr"}' \
	       $(GATE_NETLIST) > $$netlist 2> $$dir/edits;; \
	   rtl_reset) \
	     copy=$$dir/$$(basename $$target); list=$$dir/rtl.f; \
	     old="$$old" new="$$new" awk -v line=$$line 'BEGIN {old = ENVIRON["old"]; new = ENVIRON["new"]} \
	       NR == line && (n = index($$0, old)) \
	       {$$0 = substr($$0, 1, n - 1) new substr($$0, n + length(old)); edits++} \
	       {print} END {print edits + 0 > "/dev/stderr"}' $$target > $$copy 2> $$dir/edits; \
	     sed "s|^$$target\$$|$$copy|" $(GATE_FAULT_WORK)/clean/rtl.f > $$list;; \
	   *) echo "FAIL: gate-faults: $$id has an unknown kind $$kind"; status=1; continue;; \
	   esac; \
	   if test "$$(cat $$dir/edits)" = 0; then \
	     echo "FAIL: gate-faults: $$id ($$kind $$target) was not applied"; status=1; continue; fi; \
	   $(MAKE) --no-print-directory gate SYN_TOP=$(SYN_TOP) GATE_NETLIST=$$netlist GATE_WORK=$$dir/gate \
	     GATE_RTL_LIST=$$list > $$dir/gate.log 2>&1 || true; \
	   if grep -q '^FAIL: gate $(SYN_TOP) (first error' $$dir/gate/sim.log 2>/dev/null; then \
	     echo "gate-faults: $$id ($$kind $$target) caught: $$(grep -m1 '^gate: cycle' $$dir/gate/sim.log)"; \
	   else \
	     echo "FAIL: gate-faults: $$id ($$kind $$target) not caught (see $$dir/gate.log)"; status=1; \
	   fi; \
	 done < $(GATE_FAULTS); \
	 test $$status = 0 || exit 1
	@echo "PASS: gate-faults $(SYN_TOP)"

# ---- Unit RTL in Icarus -------------------------------------------------------------
# make gate-rtl-icarus SYN_TOP=<module> compiles the unit's own RTL in Icarus
# and fails while Icarus cannot read it, which is why make gate runs the
# word-level RTL of dv/gate/stk_gate_rtl.tcl instead.

.PHONY: gate-rtl-icarus

gate-rtl-icarus:
	@mkdir -p $(GATE_WORK) $(SYN_WORK)
	@if test -n "$(PNR_SOURCES)" -a -z "$(SYN_F)"; then \
	  printf '%s\n' $(PNR_SOURCES) > $(SYN_WORK)/sources.f; fi
	@test -n "$(PNR_F)" -a -f "$(PNR_F)" || { echo "FAIL: gate-rtl-icarus has no file list for $(SYN_TOP) (set SYN_F)"; exit 1; }
	@{ echo rtl/common/stk_pkg.sv; $(FLIST) $(PNR_F); echo rtl/common/stk_ram_tiles.sv; } \
	  | awk '!seen[$$0]++' > $(GATE_WORK)/icarus_rtl.f
	@$(IVERILOG) -g2012 -DSYNTHESIS -DSTK_RAM_MACROS -o $(GATE_WORK)/icarus_rtl -s $(SYN_TOP) \
	  $$(cat $(GATE_WORK)/icarus_rtl.f) $(filter dv/ram/%,$(GATE_CELLS)) > $(GATE_WORK)/icarus_rtl.log 2>&1 \
	  || { echo "FAIL: gate-rtl-icarus $(SYN_TOP): $$(grep -m1 -i 'error' $(GATE_WORK)/icarus_rtl.log)"; exit 1; }
	@echo "PASS: gate-rtl-icarus $(SYN_TOP)"
