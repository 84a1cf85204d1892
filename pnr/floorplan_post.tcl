# ============================================================================
# floorplan_post.tcl : time the reset again after the floorplan
# ============================================================================

# Takes back the exception of floorplan_pre.tcl before the constraints of
# the floorplan are written, so no later step inherits it.
unset_path_exceptions -from [get_ports i_rst_n]
