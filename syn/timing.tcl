# ============================================================================
# timing.tcl
# Pre-placement timing of a synthesized unit at one or both corners
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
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

# ---- Units -------------------------------------------------------------------
# A unit is the instance path at most two levels deep. A kept hierarchy
# separates instances with a slash and a flattened one with a dot, so both
# split levels. Every generate scope is named g_*, and it is joined to the
# name that follows it, which gives units such as u_core/g_chan[0].u_chan.
# Cells of the top module belong to "top" and ports to "port".

set unit_depth 2

proc unit_of_cell { name } {
  set levels  {}
  set pending ""
  foreach token [split [string map {\\ ""} $name] /.] {
    if { [regexp {^g_\w*(\[\d+\])?$} $token] } {
      append pending $token .
    } else {
      lappend levels $pending$token
      set pending ""
    }
  }
  if { $pending ne "" } {
    lappend levels [string trimright $pending .]
  }
  set depth [expr {min([llength $levels] - 1, $::unit_depth)}]
  if { $depth <= 0 } {
    return top
  }
  return [join [lrange $levels 0 [expr {$depth - 1}]] /]
}

proc unit_of_pin { pin } {
  if { [get_property $pin is_port] } {
    return port
  }
  return [unit_of_cell [get_full_name [get_cells -of_objects $pin]]]
}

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

# ---- Hold --------------------------------------------------------------------

proc report_hold { report } {
  set hold_slack [worst_slack BC min]
  if { $hold_slack ne "" } {
    set channel [open $report a]
    puts $channel [format "corner BC worst_hold_slack %.1f" $hold_slack]
    close $channel
  }
}

# ---- Setup ---------------------------------------------------------------------

proc report_setup { report } {
  set channel [open $report a]
  set setup_slack [worst_slack WC max]
  if { $setup_slack ne "" } {
    puts $channel [format "corner WC worst_setup_slack %.1f" $setup_slack]
  }

  # Worst slack by endpoint unit
  set endpoint_groups [dict create]
  foreach cell [all_registers] {
    dict lappend endpoint_groups [unit_of_cell [get_full_name $cell]] $cell
  }
  foreach group [lsort [dict keys $endpoint_groups]] {
    set pins [get_pins -of_objects [dict get $endpoint_groups $group] -filter "direction == input"]
    set paths [find_timing_paths -path_delay max -corner WC -sort_by_slack -to $pins]
    if { [llength $paths] > 0 } {
      puts $channel [format "endpoint %s worst_setup_slack %.1f" $group \
                       [get_property [lindex $paths 0] slack]]
    }
  }

  # The worst path to each of the SYN_PAIR_ENDPOINTS worst endpoints is
  # sorted by the units of its startpoint and endpoint. A path between two
  # units shows here even where each unit meets on its own paths.
  set pair_endpoints 5000
  if { [info exists ::env(SYN_PAIR_ENDPOINTS)] && $::env(SYN_PAIR_ENDPOINTS) ne "" } {
    set pair_endpoints $::env(SYN_PAIR_ENDPOINTS)
  }
  set pair_slack [dict create]
  set pair_count [dict create]
  set pair_paths [find_timing_paths -path_delay max -corner WC -sort_by_slack \
                    -group_path_count $pair_endpoints -endpoint_path_count 1]
  foreach path $pair_paths {
    set pair  [list [unit_of_pin [get_property $path startpoint]] \
                    [unit_of_pin [get_property $path endpoint]]]
    set slack [get_property $path slack]
    if { ![dict exists $pair_slack $pair] || $slack < [dict get $pair_slack $pair] } {
      dict set pair_slack $pair $slack
    }
    dict incr pair_count $pair
  }
  puts $channel [format "pairs endpoints %d of %d requested" [llength $pair_paths] $pair_endpoints]
  foreach {pair slack} [lsort -real -stride 2 -index 1 $pair_slack] {
    puts $channel [format "pair %s %s worst_setup_slack %.1f endpoints %d" \
                     [lindex $pair 0] [lindex $pair 1] $slack [dict get $pair_count $pair]]
  }
  close $channel

  report_checks -path_delay max -corner WC -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $report

  # Ports and RAM macros are cut off last, instead of searching again from
  # the register clock pins, because a filtered search keeps a second set of
  # arrivals, which the whole block cannot afford.
  set_false_path -from [all_inputs]
  set_false_path -to [all_outputs]
  set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*"]
  if { [llength $macros] > 0 } {
    set_false_path -from $macros
    set_false_path -to $macros
  }
  set internal_slack [worst_slack WC max]
  if { $internal_slack ne "" } {
    set channel [open $report a]
    puts $channel [format "corner WC register_to_register_slack %.1f" $internal_slack]
    close $channel
    report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
      -fields {fanout cap slew} -digits 1 >> $report
  }
}

# ---- Report --------------------------------------------------------------------
# The flow defines the corners of CORNERS. A block is timed once per corner,
# so that one process holds the arrivals of one corner only.

set report $::env(SYN_TIMING_REPORT)
set channel [open $report w]
puts $channel [format "clock_period %.1f" [get_property [get_clocks clk] period]]
close $channel
if { "BC" in $::env(CORNERS) } {
  report_hold $report
}
if { "WC" in $::env(CORNERS) } {
  report_setup $report
}
