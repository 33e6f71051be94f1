# ============================================================================
# stk_gate_rtl.tcl
# Word-level RTL of one unit for the gate comparison
# ============================================================================

# yosys -c dv/gate/stk_gate_rtl.tcl, with GATE_TOP, GATE_FILES, GATE_OUT,
# GATE_MACRO_LIBS and VERILOG_TOP_PARAMS in the environment. The unit is read
# as the synthesis flow reads it (read_slang, STK_RAM_MACROS, the same top
# parameters and, for a layout top, syn/stk_rest.tcl), then written as one
# module named <unit>_rtl, so that Icarus can run it beside the netlist.

yosys -import

set top $::env(GATE_TOP)

# ---- Read --------------------------------------------------------------------

set slang_args [list -D SYNTHESIS -D STK_RAM_MACROS --keep-hierarchy --compat=vcs \
                  --ignore-assertions --top $top]
foreach lib $::env(GATE_MACRO_LIBS) {
  read_liberty -lib $lib
  lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
}
set params {}
if {[info exists ::env(VERILOG_TOP_PARAMS)]} {
  dict for {key value} $::env(VERILOG_TOP_PARAMS) {
    lappend params "$key=$value"
    lappend slang_args -G "$key=$value"
  }
}
yosys log "stk_gate_rtl: $top, top parameters: $params"
read_slang {*}$slang_args {*}$::env(GATE_FILES)
setattr -unset init
hierarchy -check -top $top

# ---- Layout tops ---------------------------------------------------------------

if {[info exists ::env(PNR_REST_UNITS)] && $::env(PNR_REST_UNITS) ne ""} {
  set ::env(DESIGN_NAME) $top
  source $::env(GATE_REST_TCL)
}

# ---- Word-level netlist ----------------------------------------------------------
# Memories and multiplexers are converted before flatten. With flatten first,
# the whole block of make gate-top-x stopped in the memory pass at a 6 GiB
# limit. Parallel cases become chains of ternaries, whose unknown select
# merges both arms as a gate netlist does. A case statement in Verilog would
# take the default arm instead and hide an unknown select.

yosys proc
yosys opt_clean
yosys memory -nomap
yosys pmuxtree
yosys bmuxmap
yosys demuxmap
yosys bwmuxmap
yosys opt_clean
yosys flatten
yosys opt_clean -purge
yosys rename $top ${top}_rtl
yosys write_verilog -noattr $::env(GATE_OUT)
