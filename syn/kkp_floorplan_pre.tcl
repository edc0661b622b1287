# =============================================================================
# kkp_floorplan_pre.tcl : data pins only for the floorplan repair
# =============================================================================

# The reset nets are still unbuffered at the floorplan, and a recovery path
# through one can't be repaired by sizing. Leave asynchronous pins untimed
# until the floorplan is written, so that the repair works on data paths.
set_false_path -to [all_registers -async_pins]
