# ============================================================================
# final_corners.tcl : Figures of the routed block per corner
# ============================================================================

set block     [ord::get_db_block]
set cells     0
set macros    0
set area      0.0
set unrouted  0
set dbu       [$block getDbUnitsPerMicron]
set macro_masters [dict create]

# Cells, macros and area, fillers and taps left out
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[regexp {^(FILLER|DECAP|TAPCELL)} [$master getName]]} { continue }
  if {[string match BLOCK* [$master getType]]} {
    incr macros
    dict set macro_masters [$master getName] 1
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core        [$block getCoreArea]
set core_area   [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# The macros have clock-to-output arcs, so they are taken off the registers
set registers 0
foreach inst [all_registers -cells] {
  if {![dict exists $macro_masters [get_property $inst ref_name]]} { incr registers }
}

# A signal net with two or more pins and no wire is unrouted
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  if {[$net getWire] eq "NULL"} { incr unrouted }
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report [format "cells %d" $cells]
puts $report [format "registers %d" $registers]
puts $report [format "macros %d" $macros]
puts $report [format "area %.2f" $area]
puts $report [format "utilization %.2f" [expr {100.0 * $area / $core_area}]]
puts $report [format "unrouted %d" $unrouted]
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.2f hold %.2f setup_tns %.2f hold_tns %.2f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner] \
    [total_negative_slack -max -corner $corner] [total_negative_slack -min -corner $corner]]
}
close $report
