# =============================================================================
# kkp_hold.tcl : hold repair past the flow's buffer limit
# =============================================================================

# A unit whose ports feed registers directly needs a hold buffer on nearly
# every such port at the unit budget's 40 ps minimum input delay, and the
# flow's repair stops at its buffer limit. Repair the remainder here, once the
# clock tree is built, then legalize.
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
