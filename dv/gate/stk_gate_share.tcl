# ============================================================================
# stk_gate_share.tcl
# Shares identical module copies before hierarchical synthesis
# ============================================================================

# Elaboration gives every instance its own copy of its module, so the four
# channels would be synthesized four times. Copies whose bodies match are
# pointed at one of them, and hierarchy drops the rest.

set share_dir    [file dirname [file normalize [info script]]]
set share_design $::env(RESULTS_DIR)/1_1_share_in.rtlil
set share_map    $::env(RESULTS_DIR)/1_1_share_map.txt

write_rtlil $share_design
puts [exec $::env(PYTHON_EXE) $share_dir/stk_gate_share.py $share_design $share_map]
file delete $share_design

set share_fid [open $share_map r]
while { [gets $share_fid share_line] >= 0 } {
  lassign [split $share_line " "] share_old share_new
  chtype -map $share_old $share_new
}
close $share_fid

hierarchy -top $::env(DESIGN_NAME)
