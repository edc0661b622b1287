# =============================================================================
# kkp_floorplan_post.tcl : asynchronous pins timed again
# =============================================================================

unset_path_exceptions -to [all_registers -async_pins]
