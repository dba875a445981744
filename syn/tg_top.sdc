# ============================================================================
# tg_top.sdc : Clock and port delays at the ASAP7 slow corner
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 1739
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays count from the clock edge at the clock port. Layout names a
# register clock pin in port_reference, and they then count from the clock's
# arrival there, because the register across the port hangs on a tree of the
# same depth. Counted from the port, a deep tree would turn every input into
# a hold repair of the whole insertion delay.
set reference {}
if {[info exists ::port_reference]} {
  set reference [list -reference_pin $::port_reference]
}

# ----------------------------------------------------------------------------
# Budgets in ps
# ----------------------------------------------------------------------------
# The AXI peers (the host interconnect and the HBM controller) launch and
# capture every channel in a register slice on the same clock. A quarter of
# the period covers the slice's clock-to-output or setup time and the route to
# the block edge.
set peer_in_max   435
set peer_out_max  435

# No credit is taken for the peer's clock-to-output or for the route, so hold
# at the input registers is checked as if the peer's register sat at the port.
set peer_in_min   0

# The peer's hold time is taken as zero once the route to it is added.
set peer_out_min  0

# A unit synthesized alone shares each cycle evenly with the unit across the
# port, so the two halves add up to one period at the top level.
set unit_in_max   870
set unit_out_max  870

# Both sides of a unit port are registers of this clock, and hold between
# them is settled at the top level.
set unit_in_min   0
set unit_out_min  0

# ----------------------------------------------------------------------------
# Unit ports
# ----------------------------------------------------------------------------
# These cover every port of a unit that faces another unit. At the top level
# every port is replaced below by a peer budget.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock clk {*}$reference -max $unit_in_max  $data_inputs
set_input_delay  -clock clk {*}$reference -min $unit_in_min  $data_inputs
set_output_delay -clock clk {*}$reference -max $unit_out_max [all_outputs]
set_output_delay -clock clk {*}$reference -min $unit_out_min [all_outputs]

# ----------------------------------------------------------------------------
# Block ports
# ----------------------------------------------------------------------------
# The reset comes from the system's reset synchronizer and the interrupt goes
# to a registered interrupt controller, so both take the peer budget.
set peer_inputs  [get_ports -quiet -filter "direction == input" {rst_n s_axil_* m_axi_*}]
set peer_outputs [get_ports -quiet -filter "direction == output" {irq s_axil_* m_axi_*}]

if {[llength $peer_inputs] > 0} {
  set_input_delay  -clock clk {*}$reference -max $peer_in_max  $peer_inputs
  set_input_delay  -clock clk {*}$reference -min $peer_in_min  $peer_inputs
}
if {[llength $peer_outputs] > 0} {
  set_output_delay -clock clk {*}$reference -max $peer_out_max $peer_outputs
  set_output_delay -clock clk {*}$reference -min $peer_out_min $peer_outputs
}
