# ============================================================================
# floorplan_post.tcl : Time the reset again before placement
# ============================================================================

# Taken back before the floorplan's SDC is written, so every later step
# times the reset paths in full.
unset_path_exceptions -from [get_ports rst_n]
