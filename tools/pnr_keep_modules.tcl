# =============================================================================
# pnr_keep_modules.tcl : kept modules keep their ports through layout
# =============================================================================

# Runs once, before the first step changes the netlist. The setting is stored
# in the design, so every later step keeps buffers, clock trees and new logic
# to one side of each port of a kept module, and copies of a module alike.
set_opt_config -keep_module_ports 1 -share_modules 1
