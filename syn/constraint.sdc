# =============================================================================
# constraint.sdc : clocks and port delays for Chamois-TM blocks
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# Times are in picoseconds. The APB clock is not fixed by the requirements, so
# pclk is constrained at 100 MHz as a typical configuration bus rate. The flow
# takes abc's delay target from the first plain number set as clk_period, so
# the core period keeps that name.

set clk_period    2083
set apb_period    10000

create_clock -name clk -period $clk_period [get_ports clk]

# Clock arrival at the neighbours
# Port delays are given against the clock pin of one of the block's own
# flip-flops, because a neighbour on the same balanced tree sees its clock
# at that time in every corner. Against the ideal clock, the insertion delay
# would turn every input path into a hold repair after clock tree synthesis
# and be charged to every output path. A fixed source latency on a virtual
# clock does not scale from the slow to the fast corner, and at BC it asked
# for about 100 ps of hold buffering on every output of cht_regs.

set has_apb       [llength [get_ports -quiet pclk]]

if {$has_apb} {
  create_clock -name pclk -period $apb_period [get_ports pclk]

  # Every signal between clk and pclk passes a cht_sync double flip-flop in a
  # four-phase request and acknowledge handshake, and the request and response
  # words stay stable while the handshake is open. No timing relation between
  # the two clocks is assumed, so the clocks are declared asynchronous.
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# A path between two blocks is split at the port, with half the period on
# each side. Every minimum output delay is the negative of the minimum input
# delay, so a block guarantees the hold margin that its neighbour assumes.

set core_in_max   1042
set core_in_min   50
set core_out_max  1042
set core_out_min  -50

set apb_in_max    5000
set apb_in_min    50
set apb_out_max   5000
set apb_out_min   -50

set apb_names     {presetn psel penable pwrite paddr pwdata pstrb pprot prdata pready pslverr}
set core_inputs   [list]
set core_outputs  [list]

foreach port [all_inputs -no_clocks] {
  regexp {^[A-Za-z0-9_]+} [get_full_name $port] base
  if {[lsearch -exact $apb_names $base] < 0} {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  regexp {^[A-Za-z0-9_]+} [get_full_name $port] base
  if {[lsearch -exact $apb_names $base] < 0} {
    lappend core_outputs $port
  }
}

set clk_reference [lindex [all_registers -clock_pins -clock clk] 0]

set_input_delay  -clock clk -reference_pin $clk_reference -max $core_in_max  $core_inputs
set_input_delay  -clock clk -reference_pin $clk_reference -min $core_in_min  $core_inputs
set_output_delay -clock clk -reference_pin $clk_reference -max $core_out_max $core_outputs
set_output_delay -clock clk -reference_pin $clk_reference -min $core_out_min $core_outputs

if {$has_apb} {
  set apb_ports_in  [get_ports {presetn psel penable pwrite paddr* pwdata* pstrb* pprot*}]
  set apb_ports_out [get_ports {prdata* pready pslverr}]

  set pclk_reference [lindex [all_registers -clock_pins -clock pclk] 0]

  set_input_delay  -clock pclk -reference_pin $pclk_reference -max $apb_in_max  $apb_ports_in
  set_input_delay  -clock pclk -reference_pin $pclk_reference -min $apb_in_min  $apb_ports_in
  set_output_delay -clock pclk -reference_pin $pclk_reference -max $apb_out_max $apb_ports_out
  set_output_delay -clock pclk -reference_pin $pclk_reference -min $apb_out_min $apb_ports_out
}
