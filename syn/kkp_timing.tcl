# =============================================================================
# kkp_timing.tcl : setup timing reports of a mapped netlist
# =============================================================================

set path_count 20
if {[info exists env(KKP_PATH_COUNT)]} {
  set path_count $env(KKP_PATH_COUNT)
}

source [file join [file dirname [info script]] kkp_ideal.tcl]

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
puts "== Worst setup slack"
report_worst_slack -max -digits 1
puts "== Total negative slack"
report_tns -digits 1
puts "== Area"
report_design_area

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
set reg_starts [all_registers -clock_pins]
set inputs     [all_inputs -no_clocks]
set outputs    [all_outputs]

puts "== Group register to register"
report_checks -from $reg_starts -to [all_registers -data_pins] -group_count 1 -format full -digits 1
puts "== Group input to register"
report_checks -from $inputs -to [all_registers -data_pins] -group_count 1 -format full -digits 1
puts "== Group register to output"
report_checks -from $reg_starts -to $outputs -group_count 1 -format full -digits 1
puts "== Group input to output"
report_checks -from $inputs -to $outputs -group_count 1 -format full -digits 1

# -----------------------------------------------------------------------------
# Endpoints and paths
# -----------------------------------------------------------------------------
puts "== Worst endpoints"
report_checks -path_delay max -group_count 50 -format end -digits 1
puts "== Worst paths"
report_checks -path_delay max -group_count $path_count -format full -digits 1
