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

# ---- Feedthroughs --------------------------------------------------------------
# An output whose every bit is a wire from input ports joins two removed
# units (or a unit and the parent's boundary) and holds no logic of the top,
# so it is dropped, and so is every input left without a reader. Laid out,
# these wires would only add pins and widen the die that the pins set.

proc rest_cells { top selection } {
  return [llength [tee -q -s result.string select -list {*}$selection "$top/c:*" %i]]
}

set feedthroughs {}
foreach port [tee -q -s result.string select -list "$rest_top/o:*"] {
  set name [lindex [split $port /] end]
  if {[rest_cells $rest_top [list "$rest_top/w:$name" %ci*]] == 0 &&
      [llength [tee -q -s result.string select -list "$rest_top/w:$name" %ci* "$rest_top/i:*" %i]] != 0} {
    lappend feedthroughs "$rest_top/w:$name"
  }
}
if {[llength $feedthroughs] != 0} {
  delete -port {*}$feedthroughs
  opt_clean
}

set unread {}
foreach port [tee -q -s result.string select -list "$rest_top/i:*"] {
  set name [lindex [split $port /] end]
  if {[rest_cells $rest_top [list "$rest_top/w:$name" %co*]] == 0 &&
      [llength [tee -q -s result.string select -list "$rest_top/w:$name" %co* "$rest_top/o:*" %i]] == 0} {
    lappend unread "$rest_top/w:$name"
  }
}
if {[llength $unread] != 0} {
  delete -port {*}$unread
  opt_clean
}
puts "stk_rest: [llength $feedthroughs] feedthrough outputs and [llength $unread] unread inputs removed"
