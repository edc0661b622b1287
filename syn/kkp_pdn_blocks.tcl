# =============================================================================
# kkp_pdn_blocks.tcl : power grid of a unit top that holds blocks
# =============================================================================

# The platform's grid (M1 and M2 rails, M5 and M6 straps, memories joined
# from M4), with M7 straps over the whole core. A block is routed up to M6 and
# has its M6 straps as supply pins, so the M7 straps pass over it and are
# joined to those pins.

# -----------------------------------------------------------------------------
# Supplies
# -----------------------------------------------------------------------------
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDDPE$}
add_global_connection -net VDD -inst_pattern {.*} -pin_pattern {^VDDCE$}
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSS$} -ground
add_global_connection -net VSS -inst_pattern {.*} -pin_pattern {^VSSE$}
global_connect

set_voltage_domain -name CORE -power VDD -ground VSS

# -----------------------------------------------------------------------------
# Core grid
# -----------------------------------------------------------------------------
define_pdn_grid -name core -voltage_domains CORE -pins M7
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width 0.12  -spacing 0.072 -pitch 5.4  -offset 0.300
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4  -offset 0.513
add_pdn_stripe -grid core -layer M7 -width 0.288 -spacing 0.096 -pitch 10.8 -offset 1.0
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}
add_pdn_connect -grid core -layers {M6 M7}

# -----------------------------------------------------------------------------
# Blocks and memories
# -----------------------------------------------------------------------------
set block_masters {}
foreach name [split $::env(KKP_BLOCK_NAMES)] {
  if {$name ne ""} {
    lappend block_masters $name
  }
}
define_pdn_grid -name blocks -voltage_domains CORE -macro -cells $block_masters \
  -halo {2.0 2.0 2.0 2.0}
add_pdn_connect -grid blocks -layers {M6 M7}

# A grid with no instance is refused, so each memory grid is defined only
# where memories of its orientations are placed.
set upright 0
set turned 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || [lsearch -exact $block_masters [$master getName]] >= 0} {
    continue
  }
  if {[lsearch -exact {R90 R270 MXR90 MYR90} [$inst getOrient]] >= 0} {
    incr turned
  } else {
    incr upright
  }
}
if {$upright} {
  define_pdn_grid -name memories -voltage_domains CORE -macro -default \
    -orient {R0 R180 MX MY} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid memories -layers {M4 M5}
}
if {$turned} {
  define_pdn_grid -name memories_turned -voltage_domains CORE -macro -default \
    -orient {R90 R270 MXR90 MYR90} -halo {2.0 2.0 2.0 2.0}
  add_pdn_connect -grid memories_turned -layers {M4 M5}
}
