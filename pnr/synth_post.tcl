# ============================================================================
# synth_post.tcl : Port delays from the clock at one register
# ============================================================================

# The SDC counts port delays from the clock's arrival at port_reference once
# it is set. A register without an index in its name is taken, so that the
# pin reads back by name from every later SDC. A unit whose registers all
# carry an index (tg_err) takes the first indexed one that reads back alone.
foreach pattern {{^[A-Za-z0-9_.$]+/CLK$} {^[A-Za-z0-9_.$\[\]]+/CLK$}} {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set name [get_full_name $pin]
    if {[regexp $pattern $name] && [llength [get_pins -quiet $name]] == 1} {
      set ::port_reference $name
      break
    }
  }
  if {[info exists ::port_reference]} { break }
}
if {![info exists ::port_reference]} {
  error "no register clock pin for the port delays to count from"
}
puts "Port delays count from the clock at $::port_reference"
source $::env(RESULTS_DIR)/1_2_yosys.sdc
