# =============================================================================
# kkp_ideal.tcl : unplaced netlist timed on data pins only
# =============================================================================

# The reset tree is built in layout. Before that, asynchronous pins are not
# timed, and the reset nets, up to the inverters and buffers behind the
# synchronizers, are ideal.
set_false_path -to [all_registers -async_pins]

set reset_pins [get_ports -quiet {rst_n presetn}]
foreach pattern {*rst_sync*sync_q* *prst*sync_q*} {
  foreach cell [get_cells -quiet $pattern] {
    lappend reset_pins {*}[get_pins -quiet -of_objects $cell -filter "direction == output"]
  }
}

set front $reset_pins
for {set level 0} {$level < 4 && [llength $front]} {incr level} {
  set next {}
  foreach cell [get_fanout -from $front -levels 1 -only_cells] {
    if {[get_property $cell is_inverter] || [get_property $cell is_buffer]} {
      lappend next {*}[get_pins -quiet -of_objects $cell -filter "direction == output"]
    }
  }
  lappend reset_pins {*}$next
  set front $next
}

if {[llength $reset_pins]} {
  set_ideal_network $reset_pins
}
