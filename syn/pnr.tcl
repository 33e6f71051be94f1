# ============================================================================
# pnr.tcl
# Routed timing, routing and size figures of a unit
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# ---- Parasitics ----------------------------------------------------------------
# The finish step extracts the routed nets. Without its SPEF the figures would
# come from estimates, so a missing file stops the check.

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "pnr: no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# ---- Worst slack ---------------------------------------------------------------

proc worst_slack { corner delay } {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                  -group_path_count 1] {
    set slack [get_property $path slack]
    if { $worst eq "" || $slack < $worst } {
      set worst $slack
    }
  }
  return $worst
}

# ---- Routing -------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.

set block    [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

# ---- Cells and area ------------------------------------------------------------
# Fill, tap and other physical-only cells are not counted.

set dbu   [$block getDefUnits]
set cells 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP ENDCAP_PRE ENDCAP_POST} } {
    continue
  }
  if { [string match "FILLER*" [$master getName]] || [string match "DECAP*" [$master getName]] } {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]

# ---- Report --------------------------------------------------------------------

set report  $::env(PNR_REPORT)
set channel [open $report w]
puts $channel [format "clock_period %.1f" [get_property [get_clocks clk] period]]
puts $channel [format "cells %d" $cells]
puts $channel [format "cell_area %.1f" $area]
puts $channel [format "die_area %.1f" $die_area]
puts $channel [format "unrouted_nets %d" $unrouted]
foreach corner {WC BC} {
  foreach {delay name} {max setup min hold} {
    set slack [worst_slack $corner $delay]
    if { $slack ne "" } {
      puts $channel [format "corner %s worst_%s_slack %.1f" $corner $name $slack]
    }
  }
}
close $channel

report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report
report_checks -path_delay min -corner BC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report
