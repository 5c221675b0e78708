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
# Port delays refer to virtual clocks whose source latency stands for the
# clock tree of the neighbouring logic. Against the ideal clock, the block's
# own insertion delay would turn every input path into a hold repair and be
# charged to every output path after clock tree synthesis. Before the tree
# is built, the same figure is set as ideal network latency on the real
# clocks, so both sides of a port path see it. The figure is the insertion
# delay of a unit's tree on ASAP7 and is set per run by CHT_CLOCK_ARRIVAL and
# CHT_PCLK_ARRIVAL, because the APB side has far fewer flip-flops.
set clock_arrival 300
set pclk_arrival  150
if {[info exists ::env(CHT_CLOCK_ARRIVAL)]} {
  set clock_arrival $::env(CHT_CLOCK_ARRIVAL)
}
if {[info exists ::env(CHT_PCLK_ARRIVAL)]} {
  set pclk_arrival $::env(CHT_PCLK_ARRIVAL)
}

create_clock -name clk_ports -period $clk_period
set_clock_latency $clock_arrival [get_clocks clk]
set_clock_latency -source $clock_arrival [get_clocks clk_ports]

set has_apb       [llength [get_ports -quiet pclk]]

if {$has_apb} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  create_clock -name pclk_ports -period $apb_period
  set_clock_latency $pclk_arrival [get_clocks pclk]
  set_clock_latency -source $pclk_arrival [get_clocks pclk_ports]

  # Every signal between clk and pclk passes a cht_sync double flip-flop in a
  # four-phase request and acknowledge handshake, and the request and response
  # words stay stable while the handshake is open. No timing relation between
  # the two clocks is assumed, so the clocks are declared asynchronous.
  set_clock_groups -asynchronous -group [get_clocks {clk clk_ports}] \
    -group [get_clocks {pclk pclk_ports}]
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

set_input_delay  -clock clk_ports -max $core_in_max  $core_inputs
set_input_delay  -clock clk_ports -min $core_in_min  $core_inputs
set_output_delay -clock clk_ports -max $core_out_max $core_outputs
set_output_delay -clock clk_ports -min $core_out_min $core_outputs

if {$has_apb} {
  set apb_ports_in  [get_ports {presetn psel penable pwrite paddr* pwdata* pstrb* pprot*}]
  set apb_ports_out [get_ports {prdata* pready pslverr}]

  set_input_delay  -clock pclk_ports -max $apb_in_max  $apb_ports_in
  set_input_delay  -clock pclk_ports -min $apb_in_min  $apb_ports_in
  set_output_delay -clock pclk_ports -max $apb_out_max $apb_ports_out
  set_output_delay -clock pclk_ports -min $apb_out_min $apb_ports_out
}
