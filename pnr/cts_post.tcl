# ============================================================================
# cts_post.tcl : Hold repair after the clock tree
# ============================================================================

# Inputs captured on a late leaf of the tree need hold buffers for the skew
# to the reference register of the port delays, and in a small block these
# can pass the repair's default limit of a fifth of the cells.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
