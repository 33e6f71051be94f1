# ============================================================================
# timing.tcl
# Pre-placement timing of a synthesized unit at both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
# A whole-block run links the channel netlist in 1_2_block.v
load_design $::env(SYN_NETLIST) 1_synth.sdc

# The reset net is unbuffered until placement, so its fanout would swamp the
# report. Reset recovery and removal are timed after placement instead.
set_false_path -from [get_ports rst_ni]

# Likewise the output of the block's reset synchronizer, which drives every
# register of the block before placement buffers it
set reset_sync [get_cells -quiet -hierarchical *rst_sync*sync_q*]
if { [llength $reset_sync] > 0 } {
  set_false_path -from $reset_sync
}

# ---- Worst slack per corner --------------------------------------------------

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

set setup_slack [worst_slack WC max]
set hold_slack  [worst_slack BC min]

set internal_paths [find_timing_paths -path_delay max -corner WC -sort_by_slack \
                      -from [all_registers -clock_pins] -to [all_registers -data_pins]]
set internal_slack ""
if { [llength $internal_paths] > 0 } {
  set internal_slack [get_property [lindex $internal_paths 0] slack]
}

# Worst setup slack by the unit that holds the endpoint register. A kept
# hierarchy separates instances with a slash and a flattened one with a dot,
# and units are taken at most two instance levels deep.
set endpoint_groups [dict create]
foreach cell [all_registers] {
  set name  [get_full_name $cell]
  set parts [split $name /]
  if { [llength $parts] == 1 } {
    set parts [split $name .]
  }
  set depth [expr {min([llength $parts] - 1, 2)}]
  set group [expr {$depth > 0 ? [join [lrange $parts 0 [expr {$depth - 1}]] /] : "top"}]
  dict lappend endpoint_groups $group $cell
}

set report  $::env(SYN_TIMING_REPORT)
set channel [open $report w]
if { $setup_slack ne "" } {
  puts $channel [format "corner WC worst_setup_slack %.1f" $setup_slack]
}
if { $hold_slack ne "" } {
  puts $channel [format "corner BC worst_hold_slack %.1f" $hold_slack]
}
if { $internal_slack ne "" } {
  puts $channel [format "corner WC register_to_register_slack %.1f" $internal_slack]
}
foreach group [lsort [dict keys $endpoint_groups]] {
  set pins [get_pins -of_objects [dict get $endpoint_groups $group] -filter "direction == input"]
  set paths [find_timing_paths -path_delay max -corner WC -sort_by_slack -to $pins]
  if { [llength $paths] > 0 } {
    puts $channel [format "endpoint %s worst_setup_slack %.1f" $group \
                     [get_property [lindex $paths 0] slack]]
  }
}
close $channel

# ---- Worst paths ---------------------------------------------------------------

report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -fields {fanout cap slew} -digits 1 >> $report
