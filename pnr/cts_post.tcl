# ============================================================================
# cts_post.tcl : Hold repair of the input ports after the clock tree
# ============================================================================

# Every input has a minimum delay of zero, while the clock tree reaches the
# registers some 80 ps after the port, so each input path needs hold
# buffers. These can pass the repair's default limit of a fifth of the cells.
repair_timing -hold -max_buffer_percent 100 -verbose
detailed_placement
