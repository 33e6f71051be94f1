# ============================================================================
# pnr_cts.tcl
# Hold-buffer limit of clock-tree timing repair
# ============================================================================

# The flow calls repair_timing_helper once after clock-tree synthesis. Its
# buffer limit is raised to PNR_HOLD_BUFFERS percent of the instances for the
# units that syn/pnr.mk names, and every other argument is kept.

rename repair_timing_helper repair_timing_helper_flow

proc repair_timing_helper { args } {
  repair_timing_helper_flow {*}$args -max_buffer_percent $::env(PNR_HOLD_BUFFERS)
}
