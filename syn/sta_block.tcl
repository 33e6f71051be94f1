# ============================================================================
# sta_block.tcl
# Setup timing of a whole-block netlist in OpenSTA
# ============================================================================

# The Yosys netlist is read directly, without the flow's database, so a block
# of 2.6 million cells times in about 8 GB. Before placement wires carry no
# parasitics, so the result equals the flow's own pre-placement timing.

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set results $::env(SYN_RESULTS)

foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeregfile_32x46.lib
  fakeregfile_64x64.lib
  fakeregfile_128x64.lib
} {
  read_liberty $lib_dir/$lib
}

read_verilog $results/1_2_yosys.v
link_design $::env(SYN_TOP)
read_sdc $results/1_2_yosys.sdc

# Reset recovery and removal are timed after placement, as in timing.tcl
set_false_path -from [get_ports rst_ni]
set reset_sync [get_cells -quiet -hierarchical *rst_sync*sync_q*]
if { [llength $reset_sync] > 0 } {
  set_false_path -from $reset_sync
}

# ---- Worst slack -------------------------------------------------------------

set report [open $::env(SYN_STA_REPORT) w]
puts $report [format "clock_period %.1f" [get_property [get_clocks clk] period]]
set worst  [lindex [find_timing_paths -path_delay max -sort_by_slack -group_path_count 1] 0]
puts $report [format "corner WC worst_setup_slack %.1f" [get_property $worst slack]]
puts $report [format "corner WC total_negative_slack %.1f" [total_negative_slack -max]]

# ---- Start and end units -------------------------------------------------------
# A unit is the instance path two levels deep, so a path between units shows
# even when each unit meets on its own.

proc unit_of { name } {
  set parts [split $name /]
  set depth [expr {min([llength $parts] - 1, 2)}]
  if { $depth <= 0 } {
    return top
  }
  return [join [lrange $parts 0 [expr {$depth - 1}]] /]
}

set pairs [dict create]
foreach path [find_timing_paths -path_delay max -sort_by_slack -group_path_count 5000 \
                -endpoint_path_count 1] {
  set key "[unit_of [get_full_name [get_property $path startpoint]]] [unit_of \
    [get_full_name [get_property $path endpoint]]]"
  set slack [get_property $path slack]
  if { ![dict exists $pairs $key] || $slack < [lindex [dict get $pairs $key] 0] } {
    dict set pairs $key [list $slack]
  }
}
foreach key [dict keys $pairs] {
  puts $report [format "pair %-90s worst %8.1f" $key [lindex [dict get $pairs $key] 0]]
}
close $report

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $::env(SYN_STA_REPORT)
