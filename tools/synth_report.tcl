# ============================================================================
# synth_report.tcl : Timing and area report of a gatesyn netlist
# ============================================================================
# gatesyn tools/synth_report.tcl TOP NETLIST SDC SYNTH_LOG LIBERTY..
# Prints the report on standard output. Any missing input, figure or section
# stops the run with an error, so the make target fails.

lassign $argv top netlist sdc synth_log
set libs [lrange $argv 4 end]
foreach file [concat [list $netlist $sdc $synth_log] $libs] {
  if {![file isfile $file]} { error "missing input $file" }
}

proc section {title} {
  puts ""
  puts [string repeat - 78]
  puts $title
  puts [string repeat - 78]
}

# ----------------------------------------------------------------------------
# Placement-aware estimate, from the synthesis log
# ----------------------------------------------------------------------------
set channel [open $synth_log r]
set log_text [read $channel]
close $channel

set result_line ""
set path_line   ""
foreach line [split $log_text "\n"] {
  if {[string match {*\[FLOW-040\]*} $line]} { set result_line $line }
  if {[string match {*\[FLOW-046\]*} $line]} { set path_line $line }
}
if {$result_line eq ""} { error "no result line (FLOW-040) in $synth_log" }

if {[regexp {met with (-?[0-9.]+) ps to spare} $result_line -> spare]} {
  set estimate_slack $spare
} elseif {[regexp {(missed|short|late) by (-?[0-9.]+) ps} $result_line -> word late]} {
  set estimate_slack [expr {-$late}]
} elseif {[regexp {(-?[0-9.]+) ps (short|late|too late|over)} $result_line -> late]} {
  set estimate_slack [expr {-$late}]
} else {
  error "cannot read the slack from: $result_line"
}

# ----------------------------------------------------------------------------
# Netlist as written, timed with the SDC
# ----------------------------------------------------------------------------
foreach lib $libs { read_liberty $lib }
read_verilog $netlist
link_design -as_written $top
read_sdc $sdc

set netlist_slack [worst_slack -max]
set cells         [llength [get_cells *]]

set macros [dict create]
foreach cell [get_cells -filter "is_macro == true" *] {
  dict incr macros [get_property $cell ref_name]
}
set macro_total 0
dict for {name count} $macros { incr macro_total $count }

# The macros are clocked cells, so all_registers counts them too
set registers [expr {[llength [all_registers]] - $macro_total}]

puts "Synthesis report of $top"
puts "Clock clk, period [get_property [get_clocks clk] period] ps"

section "1 Summary"
puts [format "%-34s %s" "Top" $top]
puts [format "%-34s %d" "Cells (macros included)" $cells]
puts [format "%-34s %d" "Registers" $registers]
puts [format "%-34s %d" "Macros" $macro_total]
puts [format "%-34s %.1f ps" "Worst setup slack, estimate" $estimate_slack]
puts [format "%-34s %.1f ps" "Worst setup slack, netlist" $netlist_slack]
puts [format "%-34s %.1f ps" "Verdict slack (the lower)" \
  [expr {min($estimate_slack, $netlist_slack)}]]

section "2 Macros by type"
if {$macro_total == 0} {
  puts "none"
} else {
  dict for {name count} $macros { puts [format "%-34s %d" $name $count] }
}

section "3 Placement-aware estimate of synthesis"
puts [string trim $result_line]
if {$path_line ne ""} { puts [string trim $path_line] }

section "4 Netlist result"
report_results

section "5 Worst endpoints by kind"
puts "Register to register:"
report_checks -from [all_registers] -to [all_registers] -path_count 5 -format end -digits 1
puts "From an input port:"
report_checks -from [all_inputs] -path_count 5 -format end -digits 1
puts "To an output port:"
report_checks -to [all_outputs] -path_count 5 -format end -digits 1

section "6 Worst 30 endpoints"
report_checks -path_count 30 -format end -digits 1

section "7 Worst three paths"
report_checks -path_count 3 -digits 1

section "8 Cell usage"
report_cell_usage

section "9 Registers of wide fan-out"
# Loads are counted through the buffers and inverters that synthesis placed
# behind a register, which the netlist times as separate cells. Registers
# whose names differ only in their indexes form one row, followed by the
# worst path that starts at any of them.
set wide_limit 64

proc tree_loads {net depth} {
  set total [llength [get_ports -quiet -of_objects $net]]
  foreach pin [get_pins -quiet -of_objects $net -filter "direction == input"] {
    set cell [get_cells -of_objects $pin]
    if {$depth < 8 && [regexp {^(BUF|INV)} [get_property $cell ref_name]]} {
      foreach out [get_pins -of_objects $cell -filter "direction == output"] {
        set next [get_nets -quiet -of_objects $out]
        if {$next ne ""} { incr total [tree_loads $next [expr {$depth + 1}]] }
      }
    } else {
      incr total
    }
  }
  return $total
}

set wide_groups [dict create]
foreach reg [all_registers -cells] {
  if {[get_property $reg is_macro]} { continue }
  set loads 0
  foreach out [get_pins -of_objects $reg -filter "direction == output"] {
    set net [get_nets -quiet -of_objects $out]
    if {$net ne ""} { incr loads [tree_loads $net 0] }
  }
  if {$loads <= $wide_limit} { continue }
  set name [get_full_name $reg]
  regsub {\$_[A-Za-z0-9_]+$} $name {} name
  regsub -all {\[[0-9]+\]} $name {[*]} name
  dict lappend wide_groups $name [list $loads $reg]
}
puts "Registers above $wide_limit loads: [dict size $wide_groups] groups"
dict for {name members} $wide_groups {
  set loads [lsort -integer [lmap member $members {lindex $member 0}]]
  puts ""
  puts [format "%s, %d registers, %d to %d loads" $name [llength $members] \
    [lindex $loads 0] [lindex $loads end]]
  report_checks -from [lmap member $members {lindex $member 1}] -path_count 1 \
    -format end -digits 1
}

section "10 Summary line"
puts [format "summary| %s %d %d %d %.1f %.1f %s" $top $cells $registers $macro_total \
  $estimate_slack $netlist_slack \
  [join [lmap {name count} $macros {string cat $name ":" $count}] ","]]
