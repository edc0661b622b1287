# =============================================================================
# kkp_hold.tcl : hold repair past the flow's buffer limit
# =============================================================================

# The flow's hold repair after the clock tree stops at its buffer limit.
# Repair the remainder here, then legalize. Where the flow's repair met hold,
# nothing is done.
set hold_paths [find_timing_paths -path_delay min -sort_by_slack -group_path_count 1]
set hold_worst 1e30
foreach path $hold_paths {
  set slack [get_property $path slack]
  if {$slack < $hold_worst} {
    set hold_worst $slack
  }
}

if {$hold_worst < 0} {
  repair_timing -hold -max_buffer_percent 60
  detailed_placement
  check_placement -verbose
}
