# ============================================================================
# floorplan_pre.tcl : Leave the unbuffered reset out of early timing
# ============================================================================

set_false_path -from [get_ports rst_n]
