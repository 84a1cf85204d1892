# ============================================================================
# floorplan_pre.tcl : hold the reset out of floorplan timing repair
# ============================================================================

# The reset net reaches every register and stays unbuffered until the
# placement step builds its tree, so its paths would swamp the repair here.
# The false path is taken back after the floorplan (floorplan_post.tcl) and
# the reset is timed like the data from placement on.
set_false_path -from [get_ports i_rst_n]
