# =============================================================================
# constraint.sdc : clocks, crossing bounds and port delays of Chamois-TM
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
}

# -----------------------------------------------------------------------------
# Clock crossing
# -----------------------------------------------------------------------------
# clk and pclk have no phase relation. The register file passes its request
# and acknowledge through cht_sync flip-flops and holds the request and
# response words while the handshake is open. The far side takes a word two
# of its own cycles after the first synchronizer flip-flop has seen the flag,
# and that flip-flop cannot see it before its first edge after the launch.

# Registers of one clock by name. Either hierarchy separator is matched,
# because a unit run is flattened (u_apb.req_addr) and the whole block keeps
# its hierarchy (u_regs/u_core/cmd_addr).
proc crossing_registers {clock patterns} {
  set found [list]
  foreach cell [all_registers -cells -clock $clock] {
    set name [get_full_name $cell]
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend found $cell
        break
      }
    }
  }
  if {[llength $found] == 0} {
    error "no register of $clock matches $patterns"
  }
  return $found
}

if {$has_apb} {
  set request_sync   [crossing_registers clk  {*u_req_sync?*}]
  set request_words  [crossing_registers pclk {*u_apb?req_addr* *u_apb?req_wdata* *u_apb?req_write*
                                               *u_apb?req_strb*}]
  set response_sync  [crossing_registers pclk {*u_ack_sync?*}]
  set response_words [crossing_registers clk  {*u_core?rsp_rdata* *u_core?rsp_err*}]

  # Held words
  # Each word is bounded by one destination period from its launch register
  # to every register of the far clock that takes it, with clock latency
  # ignored. The handshake gives it two destination cycles, and the second is
  # left for the skew between the two clock trees, which the bound does not
  # see. The far end is named by its clock rather than by register, because
  # synthesis moves the table select check of the write word ahead of a
  # register of its own (an unnamed flip-flop fed by req_wdata bits 3 to 0).
  set_max_delay -ignore_clock_latency -from $request_words  -to [get_clocks clk]  $clk_period
  set_max_delay -ignore_clock_latency -from $response_words -to [get_clocks pclk] $apb_period

  # Synchronizer inputs
  # The first flip-flop of each synchronizer gets the same bound, so that the
  # handshake's latency is set by the two flip-flops and not by a long wire.
  # The flags are named by their clock, because synthesis may merge a flag
  # with its state register (req with the APB state in the small build).
  # Only the first flip-flop has a path from the other clock.
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to $request_sync  $clk_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk]  -to $response_sync $apb_period

  # Hold between the clocks
  # Hold is not checked from one clock to the other. A word does not change
  # until its capture has been acknowledged, and a synchronizer's first
  # flip-flop may go metastable by design. Any other setup path between the
  # clocks is timed against the closest pair of edges that OpenSTA finds (87
  # and 8 ps at these periods), which a flip-flop alone does not meet at WC,
  # so a stray path shows up as a miss.
  set_false_path -hold -from [get_clocks clk]  -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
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

# Hard macro budgets
# A block laid out as a hard macro takes the maximum delays that its parent
# adds to each port (budget.tcl), because half the period on each side
# cannot hold its paths from input to output. A port without a timed path
# in the parent gets none. The minimum delays stay as above.
if {[info exists ::env(CHT_PORT_BUDGETS)]} {
  source $::env(CHT_PORT_BUDGETS)
  set_input_delay  -clock clk -reference_pin $clk_reference -max 0 $core_inputs
  set_output_delay -clock clk -reference_pin $clk_reference -max 0 $core_outputs
  foreach {port delay} $input_budgets {
    set_input_delay -clock clk -reference_pin $clk_reference -max $delay [get_ports $port]
  }
  foreach {port delay} $output_budgets {
    set_output_delay -clock clk -reference_pin $clk_reference -max $delay [get_ports $port]
  }
}

if {$has_apb} {
  set apb_ports_in  [get_ports {presetn psel penable pwrite paddr* pwdata* pstrb* pprot*}]
  set apb_ports_out [get_ports {prdata* pready pslverr}]

  set pclk_reference [lindex [all_registers -clock_pins -clock pclk] 0]

  set_input_delay  -clock pclk -reference_pin $pclk_reference -max $apb_in_max  $apb_ports_in
  set_input_delay  -clock pclk -reference_pin $pclk_reference -min $apb_in_min  $apb_ports_in
  set_output_delay -clock pclk -reference_pin $pclk_reference -max $apb_out_max $apb_ports_out
  set_output_delay -clock pclk -reference_pin $pclk_reference -min $apb_out_min $apb_ports_out
}
