# =============================================================================
# pnr_keep_modules.tcl : kept modules keep their ports through layout
# =============================================================================

# Runs once, before the first step changes the netlist. The setting is stored
# in the design, so every later step keeps buffers, clock trees and new logic
# to one side of each port of a kept module, and copies of a module alike.
set_opt_config -keep_module_ports 1 -share_modules 1

# The cell that drives each output of a kept module is left untouched. The
# floorplan otherwise removes the logic behind outputs that the unit leaves
# unread (441 cells of itr), and the module then no longer matches its RTL.
set drivers {}
foreach module [get_cells -filter "is_hierarchical == 1" *] {
  foreach pin [get_pins -of_objects $module -filter "direction == output"] {
    set net [get_nets -quiet [get_full_name $pin]]
    foreach driver [get_pins -quiet -of_objects $net -filter "direction == output"] {
      lappend drivers [get_cells -of_objects $driver]
    }
  }
}
puts "kept modules: [llength $drivers] output drivers untouched"
if {[llength $drivers]} {
  set_dont_touch $drivers
}
