# ============================================================================
# stk_rest.tcl
# Removes laid-out units from a layout top
# ============================================================================

# Sourced by the flow's canonicalize step when PNR_REST_UNITS is set. Every
# instance of a module named in PNR_REST_UNITS leaves the netlist and each of
# its pins becomes a port of the top, named after the instance path and the
# pin (u_cnt_g_tenant_0__u_tenant_hist_o), so that the logic around the units
# can be laid out alone. Clock and reset pins of the removed units are
# dropped, because the top already has both as inputs.

set rest_top $::env(DESIGN_NAME)

# ---- Empty the units and flatten the rest ------------------------------------

foreach unit $::env(PNR_REST_UNITS) {
  blackbox "$unit\$*"
}
flatten

# ---- Pins of the removed units become ports ---------------------------------

set removed {}
foreach unit $::env(PNR_REST_UNITS) {
  if {[llength [tee -q -s result.string select -list "$rest_top/t:$unit\$*"]] == 0} {
    error "stk_rest: $rest_top holds no instance of $unit"
  }
  lappend removed "$rest_top/t:$unit\$*"
}
expose -evert {*}$removed
delete -port "$rest_top/w:*.clk_i" "$rest_top/w:*.rst_ni"
hierarchy -top $rest_top
yosys rename -unescape "$rest_top/x:*"

foreach unit $::env(PNR_REST_UNITS) {
  if {[llength [tee -q -s result.string select -list "t:$unit\$*"]] != 0} {
    error "stk_rest: $unit is still instantiated in $rest_top"
  }
}
