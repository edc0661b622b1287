# =============================================================================
# kkp.sdc : clocks and port delays of the block and its units
# =============================================================================

# Times in ps and loads in fF, the units of the ASAP7 libraries

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------
set clk_period      3000.0
set pclk_period     3000.0
set clk_unc_setup   100.0
set clk_unc_hold    20.0
# Ports of the block: a fifth of the period outside on each side
set in_delay_max    600.0
set in_delay_min    60.0
set out_delay_max   600.0
set out_delay_min   60.0
set apb_delay_max   600.0
set apb_delay_min   60.0

# Ports of a unit run alone: unit outputs leave registers, so an input
# arrives after clock-to-output and a wire, and an output is due by then
set ports top
if {[info exists env(KKP_PORTS)]} {
  set ports $env(KKP_PORTS)
}
if {$ports eq "unit"} {
  set in_delay_max  400.0
  set in_delay_min  40.0
  set out_delay_max [expr {$clk_period - $clk_unc_setup - 400.0}]
  set out_delay_min 40.0
}

# A module laid out alone as a part of its unit drives logic of the unit in
# the same cycle, so its outputs are due by 1400 ps.
if {$ports eq "part"} {
  set in_delay_max  400.0
  set in_delay_min  40.0
  set out_delay_max 1500.0
  set out_delay_min 40.0
}

set port_load       4.0
set port_drive_cell BUFx2_ASAP7_75t_R

# Raw asynchronous resets of the design at hand, which feed only a reset
# synchronizer. Units below the top take a synchronized rst_n, which is timed.
set raw_resets {}
if {[info exists env(KKP_RAW_RESETS)]} {
  set raw_resets $env(KKP_RAW_RESETS)
}

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
create_clock -name clk -period $clk_period [get_ports clk]

set has_pclk [llength [get_ports -quiet pclk]]
if {$has_pclk} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
}

set_clock_uncertainty -setup $clk_unc_setup [all_clocks]
set_clock_uncertainty -hold  $clk_unc_hold  [all_clocks]

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------
# The APB bridge carries every value across with a request and acknowledge
# handshake, so data is held for at least two cycles of the receiving clock.
# One clk period bounds the skew between the bits of a word.
if {$has_pclk} {
  set_max_delay $clk_period -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay $clk_period -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# APB ports belong to pclk, every other port to clk
set apb_pattern {^(presetn|psel|penable|pwrite|pready|pslverr|(paddr|pwdata|pstrb|pprot|prdata)(\[[0-9]+\])?)$}
set clk_inputs  {}
set clk_outputs {}
set apb_inputs  {}
set apb_outputs {}
foreach port [all_inputs -no_clocks] {
  if {$has_pclk && [regexp $apb_pattern [get_full_name $port]]} {
    lappend apb_inputs $port
  } else {
    lappend clk_inputs $port
  }
}
foreach port [all_outputs] {
  if {$has_pclk && [regexp $apb_pattern [get_full_name $port]]} {
    lappend apb_outputs $port
  } else {
    lappend clk_outputs $port
  }
}

# Unit ports are timed from the clock at one of the unit's own flip-flops,
# which stands for the neighbours' registers inside the block's balanced
# tree. A path through a port then sees the tree's latency at both ends, at
# each corner. Before the tree is built, and in synthesis, that clock is the
# ideal edge. The block's own ports keep the ideal clock.
set port_reference {}
if {$ports ne "top"} {
  set flops {}
  foreach cell [all_registers -clock clk -cells] {
    if {[string match DFFH* [get_property $cell ref_name]]} {
      dict set flops [get_full_name $cell] $cell
    }
  }
  if {[dict size $flops]} {
    set first [lindex [lsort [dict keys $flops]] 0]
    set clock_pin [get_pins -of_objects [dict get $flops $first] -filter "name == CLK"]
    set port_reference [list -reference_pin $clock_pin]
  }
}

set_input_delay  -max $in_delay_max  -clock clk {*}$port_reference $clk_inputs
set_input_delay  -min $in_delay_min  -clock clk {*}$port_reference $clk_inputs
set_output_delay -max $out_delay_max -clock clk {*}$port_reference $clk_outputs
set_output_delay -min $out_delay_min -clock clk {*}$port_reference $clk_outputs

if {[llength $apb_inputs]} {
  set_input_delay  -max $apb_delay_max -clock pclk $apb_inputs
  set_input_delay  -min $apb_delay_min -clock pclk $apb_inputs
  set_output_delay -max $apb_delay_max -clock pclk $apb_outputs
  set_output_delay -min $apb_delay_min -clock pclk $apb_outputs
}

set_driving_cell -lib_cell $port_drive_cell -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# -----------------------------------------------------------------------------
# Reset exceptions
# -----------------------------------------------------------------------------
# A raw reset is asserted asynchronously and released through a two-stage
# synchronizer, so no path from its port is timed.
foreach name $raw_resets {
  set port [get_ports -quiet $name]
  if {[llength $port]} {
    set_false_path -from $port
  }
}
