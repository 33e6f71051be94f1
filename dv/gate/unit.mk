# ============================================================================
# unit.mk
# stk_axi top-level test of the synthesized netlist
# ============================================================================

# make gate-top runs outside CI, like make pnr. It synthesizes stk_axi at the
# reduced configuration stk_gate_pkg::STK_CFG_GATE, builds the top-level
# testbench around the netlist with the ASAP7 cell models, and runs
# GTOP_RUNS. make gate-top-rtl runs the same wrapper and configuration on the
# RTL, so that a netlist failure can be told from a failure of the reduced
# configuration. The synthesis first waits for GTOP_MEM_GB of available
# memory, each Verilator build of the netlist for GTOP_BUILD_MEM_GB (the
# channel library's peak of 6 GB and 3 GB to spare), and the RTL build for
# GTOP_RTL_MEM_GB. Each wait fails after GTOP_MEM_WAIT minutes.
#
# The synthesis is hierarchical. Elaboration gives every instance its own
# module, so dv/gate/stk_gate_share.tcl first points identical copies at one
# of them. The four channels, and the decoder inside each, are then one
# module synthesized once and instantiated four times. The flat synthesis of
# the same configuration ran out of memory at 6.0 GB after 59 minutes.

GTOP_BUILD        := $(BUILD)/gate_top
GTOP_CFG          := stk_gate_pkg::STK_CFG_GATE
GTOP_SOURCES      := $(GTOP_BUILD)/sources.f
GTOP_SYN_WORK     =  $(abspath $(BUILD)/syn/stk_gate_axi)
GTOP_NETLIST      =  $(GTOP_SYN_WORK)/results/asap7/stk_gate_axi/base/1_2_yosys.v
GTOP_STAT         =  $(GTOP_SYN_WORK)/reports/asap7/stk_gate_axi/base/synth_stat.txt
GTOP_SHARE_LOG    =  $(GTOP_SYN_WORK)/logs/asap7/stk_gate_axi/base/1_1_yosys_canonicalize.log
# The platform's sequential cells are replaced by the models of
# dv/gate/stk_gate_seq_cells.v, because Verilator runs their UDPs out of step
# (make gate-top-seq-case).
GTOP_CELL_DIR     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GTOP_SEQ_UDP      := $(GTOP_CELL_DIR)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GTOP_SEQ_MODELS   := dv/gate/stk_gate_seq_cells.v
GTOP_CELLS        := $(filter-out $(GTOP_SEQ_UDP),$(wildcard $(GTOP_CELL_DIR)/*RVT*.v)) \
                     $(GTOP_CELL_DIR)/empty.v $(GTOP_SEQ_MODELS)
GTOP_MACROS       := dv/ram/stk_regfile_model.sv dv/ram/fakeregfile_32x46.sv \
                     dv/ram/fakeregfile_64x64.sv dv/ram/fakeregfile_128x64.sv
GTOP_WRAP         := dv/gate/stk_gate_pkg.sv dv/gate/stk_axi_gate.sv
# The testbench is built without its coverage files, whose binds name RTL
# modules that the netlist does not hold and whose exit hook needs the
# coverage runtime.
GTOP_TB           =  $(filter-out $(COV_TOP_FILES),$(TOP_TB))
GTOP_PKGS         =  $(filter %_pkg.sv,$(TOP_RTL))
GTOP_RUNS         ?= smoke:1 random:1
GTOP_TIMEOUT      ?= 14400
GTOP_MEM_GB       ?= 8
GTOP_BUILD_MEM_GB ?= 9
GTOP_RTL_MEM_GB   ?= 5
GTOP_MEM_WAIT     ?= 60

# The netlist makes one very large model, so the C++ is split finely and
# built at -O1.
GTOP_VFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) --build-jobs 4 --output-groups 0 \
  --output-split-cfuncs 2000 --output-split 20000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  -Idv/top --top-module stk_tb_top

define GTOP_WAIT_MEMORY
waited=0; \
while avail=$$(free -g | awk '/^Mem:/ {print $$7}'); test "$$avail" -lt $(1); do \
  test $$waited -lt $(GTOP_MEM_WAIT) \
    || { echo "FAIL: gate-top: $$avail GB available after $$waited min, $(1) GB needed"; exit 1; }; \
  echo "gate-top: $$avail GB available, waiting for $(1) GB"; \
  sleep 60; waited=$$((waited + 1)); \
done; \
echo "gate-top: $$avail GB available"
endef

.PHONY: gate-top gate-top-synth gate-top-build gate-top-run gate-top-rtl

gate-top:
	@start=$$(date +%s); status=0; \
	 if $(MAKE) --no-print-directory gate-top-synth && \
	    $(MAKE) --no-print-directory gate-top-build && \
	    $(MAKE) --no-print-directory gate-top-run; then :; else status=1; fi; \
	 echo "gate-top: took $$(( ($$(date +%s) - start + 30) / 60 )) min"; \
	 test $$status = 0 || { echo "FAIL: gate-top"; exit 1; }; \
	 echo "PASS: gate-top"

# ---- Synthesis -------------------------------------------------------------------
# The file list is rtl/stk_axi.f with the reduced configuration and the
# packed-port top added.

$(GTOP_SOURCES): rtl/stk_axi.f dv/gate/unit.mk
	@mkdir -p $(GTOP_BUILD)
	@{ $(FLIST) rtl/stk_axi.f; echo dv/gate/stk_gate_pkg.sv; echo dv/gate/stk_gate_axi.sv; } > $@

gate-top-synth: $(GTOP_SOURCES)
	@$(call GTOP_WAIT_MEMORY,$(GTOP_MEM_GB))
	@start=$$(date +%s); \
	 $(MAKE) --no-print-directory synth-netlist SYN_TOP=stk_gate_axi SYN_F=$(GTOP_SOURCES) \
	   VERILOG_TOP_PARAMS="CFG $(GTOP_CFG)" SYN_CORES=1 SYNTH_HIERARCHICAL=1 \
	   SYNTH_CANONICALIZE_TCL=$(abspath dv/gate/stk_gate_share.tcl); \
	 echo "gate-top: synthesis took $$(( ($$(date +%s) - start + 30) / 60 )) min"
	@test -f $(GTOP_NETLIST) || { echo "FAIL: gate-top: no netlist $(GTOP_NETLIST)"; exit 1; }
	@grep '^stk_gate_share: [0-9]* modules' $(GTOP_SHARE_LOG) \
	   || { echo "FAIL: gate-top: no module sharing in $(GTOP_SHARE_LOG)"; exit 1; }
	@for expected in stk_chan:4 stk_ecc_dec:1; do \
	   unit=$${expected%:*}; \
	   counts=$$(awk -v unit=$$unit 'BEGIN {prefix = "\\" unit "$$"} \
	      $$1 == "module" && index($$2, prefix) == 1 {defined++} \
	      $$1 != "module" && index($$1, prefix) == 1 && NF > 2 {used++} \
	      END {print defined + 0, used + 0}' $(GTOP_NETLIST)); \
	   set -- $$counts; \
	   echo "gate-top: $$unit defined $$1 time(s), instantiated $$2 time(s)"; \
	   test "$$1:$$2" = "1:$${expected#*:}" \
	     || { echo "FAIL: gate-top: $$unit is not one module instantiated $${expected#*:} time(s)"; exit 1; }; \
	 done
	@cells=$$(awk '/cells$$/ && $$1 ~ /^[0-9]+$$/ {n = $$1} END {print n}' $(GTOP_STAT)); \
	 macros=$$(awk '/=== design hierarchy ===/ {n = 0} $$NF ~ /^fakeregfile_/ {n += $$1} END {print n + 0}' $(GTOP_STAT)); \
	 test -n "$$cells" || { echo "FAIL: gate-top: no cell count in $(GTOP_STAT)"; exit 1; }; \
	 echo "gate-top: stk_gate_axi cells $$cells, of which $$macros register-file macros"

# ---- Netlist build ----------------------------------------------------------------
# A flat Verilator build of the netlist (1.67 million cells) was stopped by
# the kernel at 8.9 GB within three minutes, and the first pass of
# Verilator's --hierarchical mode, which still reads every module, passed
# 8 GB. The channel and each port are therefore built first as libraries of
# their own (--lib-create), and the top build links them. The one channel
# module is built once. dv/gate/stk_gate_split.py writes each netlist module
# to its own file under a plain name, and Verilator finds the files through
# -y, so each build reads only the modules below its top. Every build runs
# under dv/gate/stk_gate_guard.sh, which stops it when less than
# GTOP_MIN_AVAIL_GB remains available.
#
# Every C++ file is compiled on its own (--output-groups 0). Verilator
# otherwise joins the files into one unit per build job, and one such unit
# of the channel took cc1plus past 3 GB within two minutes. A library whose
# archive exists is kept, and one whose C++ was written but not compiled is
# only compiled, so a stopped build goes on where it stopped. The netlist is
# split again only when it is newer than the split, and the libraries are
# removed when the cell or macro models differ from those they were built
# with (models.txt).

GTOP_BLOCKS       ?= stk_chan stk_port_axi
GTOP_MIN_AVAIL_GB ?= 2
GTOP_GATE         ?= $(GTOP_BUILD)/gate
GTOP_LABEL        ?= gate_top
GTOP_SPLIT         = $(GTOP_GATE)/netlist
GTOP_LIBS          = $(GTOP_GATE)/lib
GTOP_LIB_VFLAGS   := --cc --build --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style $(LINT_WAIVERS) --build-jobs 4 --output-groups 0 \
  --output-split-cfuncs 2000 --output-split 20000 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale 1ps/1ps

gate-top-build: gate-top-seq-models
	@test -f $(GTOP_NETLIST) || { echo "FAIL: gate-top: no netlist $(GTOP_NETLIST) (run make gate-top-synth)"; exit 1; }
	@if test ! $(GTOP_SPLIT)/blocks.txt -nt $(GTOP_NETLIST); then \
	   rm -rf $(GTOP_SPLIT) $(GTOP_LIBS); \
	   $(PYTHON) dv/gate/stk_gate_split.py $(GTOP_NETLIST) $(GTOP_SPLIT) $(GTOP_BLOCKS) || exit 1; \
	 fi
	@models=$$(md5sum $(GTOP_CELLS) $(GTOP_MACROS)); \
	 if test -d $(GTOP_LIBS) && test "$$models" != "$$(cat $(GTOP_LIBS)/models.txt 2>/dev/null)"; then \
	   echo "gate-top: cell or macro models changed, libraries removed"; rm -rf $(GTOP_LIBS); \
	 fi; \
	 mkdir -p $(GTOP_LIBS); echo "$$models" > $(GTOP_LIBS)/models.txt
	@start=$$(date +%s); \
	 for block in $$(cat $(GTOP_SPLIT)/blocks.txt); do \
	   dir=$(GTOP_LIBS)/$$block; \
	   if test -f $$dir/lib$$block.a; then echo "gate-top: $$block library kept"; continue; fi; \
	   $(call GTOP_WAIT_MEMORY,$(GTOP_BUILD_MEM_GB)); \
	   makefile=$$(ls $$dir/V*.mk 2>/dev/null | grep -v '_classes[.]mk$$' || true); \
	   if test -n "$$makefile"; then \
	     dv/gate/stk_gate_guard.sh $(GTOP_MIN_AVAIL_GB) $(GTOP_LIBS)/$$block.cxx.log \
	       $(MAKE) -C $$dir -f $$(basename $$makefile) -j4 OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0 \
	       || exit 1; \
	   else \
	     dv/gate/stk_gate_guard.sh $(GTOP_MIN_AVAIL_GB) $(GTOP_LIBS)/$$block.log \
	       $(VERILATOR) $(GTOP_LIB_VFLAGS) --lib-create $$block --top-module $$block \
	       -Mdir $$dir -y $(GTOP_SPLIT) $(GTOP_SPLIT)/$$block.v \
	       $(GTOP_CELLS) $(GTOP_MACROS) || exit 1; \
	   fi; \
	 done; \
	 $(call GTOP_WAIT_MEMORY,$(GTOP_BUILD_MEM_GB)); \
	 libs=$$(for block in $$(cat $(GTOP_SPLIT)/blocks.txt); do \
	   echo $(GTOP_LIBS)/$$block/$$block.sv $(abspath $(GTOP_LIBS))/$$block/lib$$block.a; done); \
	 dv/gate/stk_gate_guard.sh $(GTOP_MIN_AVAIL_GB) $(GTOP_GATE)/build.log \
	   $(VERILATOR) $(GTOP_VFLAGS) --timescale 1ps/1ps -Mdir $(GTOP_GATE)/obj -o ../Vstk_tb_top \
	   -y $(GTOP_SPLIT) $(GTOP_PKGS) $(GTOP_WRAP) $$libs $(GTOP_CELLS) $(GTOP_MACROS) $(GTOP_TB) \
	   || exit 1; \
	 echo "gate-top: netlist build took $$(( ($$(date +%s) - start + 30) / 60 )) min"

# ---- Runs -------------------------------------------------------------------------

gate-top-run:
	@test -x $(GTOP_GATE)/Vstk_tb_top || { echo "FAIL: gate-top: no netlist build (run make gate-top-build)"; exit 1; }
	@TOP_KNOWN_FAIL="" TOP_COUNTER_CHECK=1 TOP_JOBS=2 TOP_TIMEOUT=$(GTOP_TIMEOUT) TOP_LABEL=$(GTOP_LABEL) \
	  dv/top/run_top.sh $(GTOP_GATE) $(GTOP_RUNS)

# ---- Reset from X in Icarus -------------------------------------------------------
# make gate-top-x runs make gate on the netlist of gate-top-synth: the
# word-level RTL of stk_gate_axi at STK_CFG_GATE beside the netlist in Icarus
# from X, both with the cells and macro models of make gate, compared in
# every cycle. Every input stays at zero, which is the idle value of each, so
# there is no random phase, and output bits that the RTL never shows as known
# (data fields) are counted, not failed. Each step of make gate runs under a
# limit of GTOP_X_MEM_KB of virtual memory. The compile of the netlist alone
# peaked near 16 GB, so the target waits for GTOP_X_MEM_GB and runs alone.
# The comparison has not been run: an Icarus compile of the RTL side alone
# was stopped unfinished after an hour at 2.8 GB.

GTOP_X_WORK   := $(GTOP_BUILD)/x
GTOP_X_MEM_KB ?= 20971520
GTOP_X_MEM_GB ?= 17

.PHONY: gate-top-x

gate-top-x: $(GTOP_SOURCES)
	@test -f $(GTOP_NETLIST) || { echo "FAIL: gate-top-x: no netlist $(GTOP_NETLIST) (run make gate-top-synth)"; exit 1; }
	@$(call GTOP_WAIT_MEMORY,$(GTOP_X_MEM_GB))
	@mkdir -p $(GTOP_X_WORK)
	@rm -f $(GTOP_X_WORK)/steps.time
	@status=0; \
	 $(MAKE) --no-print-directory gate SYN_TOP=stk_gate_axi SYN_F=$(GTOP_SOURCES) \
	   VERILOG_TOP_PARAMS="CFG $(GTOP_CFG)" GATE_NETLIST=$(GTOP_NETLIST) GATE_WORK=$(abspath $(GTOP_X_WORK)) \
	   GATE_RESET_CYCLES=16 GATE_IDLE_CYCLES=256 GATE_RANDOM_CYCLES=0 \
	   GATE_RUN="$(abspath dv/gate/stk_gate_limit.sh) $(GTOP_X_MEM_KB) $(abspath $(GTOP_X_WORK))/steps.time" \
	   || status=1; \
	 sed 's/^/gate-top-x: /' $(GTOP_X_WORK)/steps.time 2>/dev/null || true; \
	 test $$status = 0 || { echo "FAIL: gate-top-x"; exit 1; }
	@echo "PASS: gate-top-x"

# ---- Elaborated design through the split and libraries ---------------------------
# make gate-top-elab takes the design as the synthesis step reads it, after
# module sharing and before any mapping, writes it as word-level Verilog and
# sends it through the same split, library builds and runs as the netlist.
# It takes about ten minutes at 1 GB and waits for GTOP_ELAB_MEM_GB. A fault
# of the synthesis reading, the sharing, the split or the library flow shows
# here before the netlist is built. Before stk_bank_ready was fixed, this
# design failed as the netlist of e8bccb3 did, because read_slang dropped
# the writes to a ref argument.

GTOP_ELAB_WORK    =  $(abspath $(GTOP_BUILD)/elab/syn)
GTOP_ELAB_CANON   =  $(GTOP_ELAB_WORK)/results/asap7/stk_gate_axi/base/1_1_yosys_canonicalize.rtlil
GTOP_ELAB_NETLIST := $(GTOP_BUILD)/elab/stk_gate_axi_elab.v
GTOP_ELAB_SHARE   =  $(GTOP_ELAB_WORK)/logs/asap7/stk_gate_axi/base/1_1_yosys_canonicalize.log
GTOP_ELAB_MEM_GB  ?= 3

.PHONY: gate-top-elab gate-top-elab-canon

gate-top-elab-canon:
	@+$(SYN_FLOW) SYNTH_HIERARCHICAL=1 $(GTOP_ELAB_CANON)

gate-top-elab: $(GTOP_SOURCES)
	@$(call GTOP_WAIT_MEMORY,$(GTOP_ELAB_MEM_GB))
	@mkdir -p $(GTOP_BUILD)/elab
	@$(MAKE) --no-print-directory gate-top-elab-canon SYN_TOP=stk_gate_axi SYN_F=$(GTOP_SOURCES) \
	   SYN_WORK=$(GTOP_ELAB_WORK) VERILOG_TOP_PARAMS="CFG $(GTOP_CFG)" SYN_CORES=1 \
	   SYNTH_CANONICALIZE_TCL=$(abspath dv/gate/stk_gate_share.tcl) > $(GTOP_BUILD)/elab/canon.log 2>&1 \
	   || { tail -20 $(GTOP_BUILD)/elab/canon.log; echo "FAIL: gate-top-elab (elaboration)"; exit 1; }
	@grep '^stk_gate_share: [0-9]* modules' $(GTOP_ELAB_SHARE) \
	   || { echo "FAIL: gate-top-elab: no module sharing in $(GTOP_ELAB_SHARE)"; exit 1; }
	@$(YOSYS) -q -l $(GTOP_BUILD)/elab/yosys.log -p "read_rtlil $(GTOP_ELAB_CANON); \
	   hierarchy -top stk_gate_axi; proc; memory -nomap; bwmuxmap; opt_clean; \
	   write_verilog -noattr $(GTOP_ELAB_NETLIST)" > /dev/null \
	   || { echo "FAIL: gate-top-elab (word-level netlist)"; exit 1; }
	@$(MAKE) --no-print-directory gate-top-build gate-top-run GTOP_NETLIST=$(GTOP_ELAB_NETLIST) \
	   GTOP_GATE=$(GTOP_BUILD)/elab/gate GTOP_LABEL=gate_top_elab GTOP_BUILD_MEM_GB=$(GTOP_ELAB_MEM_GB)

# ---- read_slang and ref arguments -----------------------------------------------
# make gate-top-ref-case reads the smallest case of a function that writes
# through a ref argument and evaluates it. It fails while read_slang drops
# the writes (Known Issues, section 2), and lint refuses ref arguments in
# the RTL until it passes.

GTOP_REF_CASE := dv/tests/cases/read_slang_ref.sv

.PHONY: gate-top-ref-case
gate-top-ref-case:
	@mkdir -p $(GTOP_BUILD)
	@$(YOSYS) -l $(GTOP_BUILD)/ref_case.log -p "read_slang $(GTOP_REF_CASE) --top read_slang_ref; \
	   proc; opt; eval -set a_i 4'h3 -set b_i 4'h5 -show list_o" > /dev/null \
	   || { echo "FAIL: gate-top-ref-case (yosys, see $(GTOP_BUILD)/ref_case.log)"; exit 1; }
	@result=$$(sed -n 's/^Eval result: .list_o = \(.*\)[.]$$/\1/p' $(GTOP_BUILD)/ref_case.log); \
	 echo "gate-top-ref-case: list_o = $$result, 8'01010011 expected"; \
	 test "$$result" = "8'01010011" || { echo "FAIL: gate-top-ref-case"; exit 1; }; \
	 echo "PASS: gate-top-ref-case"

# ---- Sequential cells ------------------------------------------------------------------
# make gate-top-seq-models runs dv/tests/cases/asap7_seq_udp.sv, a chain of
# the platform's flops in which every sampler must show its source's value
# of the cycle before, in Icarus with the platform's cell files, which checks
# the case, and in Verilator with GTOP_CELLS. Both must pass, and
# gate-top-build runs it first. make gate-top-seq-case adds the Verilator run
# with the platform's sequential UDPs and fails while Verilator runs them out
# of step (Known Issues, section 1).

GTOP_SEQ_CASE   := dv/tests/cases/asap7_seq_udp.sv
GTOP_SEQ_WORK   := $(GTOP_BUILD)/seq_case
GTOP_SEQ_VFLAGS := --binary -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --top-module asap7_seq_udp

.PHONY: gate-top-seq-models gate-top-seq-case

gate-top-seq-models:
	@mkdir -p $(GTOP_SEQ_WORK)
	@$(IVERILOG) -g2012 -o $(GTOP_SEQ_WORK)/icarus -s asap7_seq_udp $(GTOP_SEQ_CASE) \
	   $(wildcard $(GTOP_CELL_DIR)/*RVT*.v) $(GTOP_CELL_DIR)/empty.v > $(GTOP_SEQ_WORK)/icarus.build.log 2>&1 \
	   && vvp -n $(GTOP_SEQ_WORK)/icarus > $(GTOP_SEQ_WORK)/icarus.log 2>&1 \
	   && grep '^PASS: asap7_seq_udp' $(GTOP_SEQ_WORK)/icarus.log > /dev/null \
	   || { cat $(GTOP_SEQ_WORK)/icarus.log; echo "FAIL: gate-top-seq-models (Icarus, platform cells)"; exit 1; }
	@echo "gate-top-seq-models: Icarus with the platform cells passed"
	@$(VERILATOR) $(GTOP_SEQ_VFLAGS) -Mdir $(GTOP_SEQ_WORK)/models $(GTOP_SEQ_CASE) $(GTOP_CELLS) \
	   > $(GTOP_SEQ_WORK)/models.build.log 2>&1 \
	   && $(GTOP_SEQ_WORK)/models/Vasap7_seq_udp > $(GTOP_SEQ_WORK)/models.log 2>&1 \
	   && grep '^PASS: asap7_seq_udp' $(GTOP_SEQ_WORK)/models.log > /dev/null \
	   || { cat $(GTOP_SEQ_WORK)/models.log; echo "FAIL: gate-top-seq-models (Verilator, $(GTOP_SEQ_MODELS))"; exit 1; }
	@echo "gate-top-seq-models: Verilator with $(GTOP_SEQ_MODELS) passed"

gate-top-seq-case: gate-top-seq-models
	@$(VERILATOR) $(GTOP_SEQ_VFLAGS) -Mdir $(GTOP_SEQ_WORK)/udp $(GTOP_SEQ_CASE) \
	   $(wildcard $(GTOP_CELL_DIR)/*RVT*.v) $(GTOP_CELL_DIR)/empty.v > $(GTOP_SEQ_WORK)/udp.build.log 2>&1 \
	   && $(GTOP_SEQ_WORK)/udp/Vasap7_seq_udp > $(GTOP_SEQ_WORK)/udp.log 2>&1 \
	   || { cat $(GTOP_SEQ_WORK)/udp.log; echo "FAIL: gate-top-seq-case (Verilator build or run)"; exit 1; }
	@grep '^\(PASS\|FAIL\): asap7_seq_udp' $(GTOP_SEQ_WORK)/udp.log \
	   || { echo "FAIL: gate-top-seq-case (no result in $(GTOP_SEQ_WORK)/udp.log)"; exit 1; }
	@grep '^PASS: asap7_seq_udp' $(GTOP_SEQ_WORK)/udp.log > /dev/null \
	   || { echo "FAIL: gate-top-seq-case (Verilator with the platform UDPs)"; exit 1; }
	@echo "PASS: gate-top-seq-case"

# ---- RTL of the same wrapper and configuration -------------------------------------
# stk_axi is the wrapper here, so the RTL top is compiled from a copy renamed
# stk_axi_rtl, with the register-file macros and their models as in the
# netlist.

GTOP_RTL_TOP := $(GTOP_BUILD)/rtl/stk_axi_rtl.sv

$(GTOP_RTL_TOP): rtl/top/stk_axi.sv
	@mkdir -p $(GTOP_BUILD)/rtl
	@sed 's/^module stk_axi #(/module stk_axi_rtl #(/' $< > $@
	@grep -q '^module stk_axi_rtl #(' $@ || { echo "FAIL: gate-top-rtl: rename of stk_axi"; exit 1; }

$(GTOP_BUILD)/rtl/Vstk_tb_top: $(GTOP_RTL_TOP) $(TOP_RTL) $(TOP_TB) $(TOP_INC) $(GTOP_WRAP) \
                               dv/gate/stk_gate_axi.sv rtl/common/stk_ram_tiles.sv dv/gate/unit.mk
	@$(call GTOP_WAIT_MEMORY,$(GTOP_RTL_MEM_GB))
	@$(VERILATOR) $(GTOP_VFLAGS) +define+STK_RAM_MACROS +define+STK_GATE_DUT=stk_axi_rtl \
	  -Mdir $(GTOP_BUILD)/rtl/obj -o ../Vstk_tb_top \
	  $(filter-out rtl/top/stk_axi.sv,$(TOP_RTL)) rtl/common/stk_ram_tiles.sv $(GTOP_RTL_TOP) \
	  dv/gate/stk_gate_pkg.sv dv/gate/stk_gate_axi.sv dv/gate/stk_axi_gate.sv $(GTOP_MACROS) $(GTOP_TB) \
	  > $(GTOP_BUILD)/rtl/build.log 2>&1 \
	  || { tail -30 $(GTOP_BUILD)/rtl/build.log; echo "FAIL: gate-top-rtl (build, see $(GTOP_BUILD)/rtl/build.log)"; exit 1; }

gate-top-rtl: $(GTOP_BUILD)/rtl/Vstk_tb_top
	@TOP_KNOWN_FAIL="" TOP_COUNTER_CHECK=1 TOP_JOBS=2 TOP_LABEL=gate_top_rtl \
	  dv/top/run_top.sh $(GTOP_BUILD)/rtl $(GTOP_RUNS)
