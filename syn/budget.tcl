# =============================================================================
# budget.tcl : port delays of a hard macro from its parent
# =============================================================================

set top $::env(DESIGN_NAME)

# -----------------------------------------------------------------------------
# Parent with the block's netlist in place of its model
# -----------------------------------------------------------------------------

foreach lib [concat $::env(WC_NLDM_LIB_FILES) $::env(ADDITIONAL_LIBS)] {
  read_liberty $lib
}
read_verilog $::env(SPLIT_NETLIST)
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $top
read_sdc $::env(SDC_FILE)
set period [get_property [get_clocks clk] period]

# -----------------------------------------------------------------------------
# Budgets
# -----------------------------------------------------------------------------
# An input takes the parent's arrival at the block's first cells, and an
# output the parent's delay after it, from the worst required time of the
# parent's loads. Pins without a timed path are left out. Before layout no
# wire has delay, so each budget adds a margin for the parent's buffers and
# wires at the macro. Without it the path from tq_nonempty through
# best_class to the dequeue request kept its +1 ps of the netlists, and
# after clock tree synthesis of the parent it missed setup by 88 ps, of
# which 81 ps from the port to the macro pin and 55 ps from the macro to the
# flip-flop (32 ps before layout).

set margin 50

proc timed {value} {
  return [expr {[string is double -strict $value] && abs($value) < 1e20}]
}

proc worst_arrival {pins} {
  set worst ""
  foreach pin $pins {
    foreach edge {rise fall} {
      set arrival [get_property $pin arrival_max_$edge]
      if {[timed $arrival] && ($worst eq "" || $arrival > $worst)} {
        set worst $arrival
      }
    }
  }
  return $worst
}

# Required time of each load and edge, its arrival plus its slack. A port
# load takes the arrival of the block's own pin.
proc worst_required {pins ports inner} {
  set worst ""
  foreach load [concat $pins $ports] {
    set source [expr {$load in $ports ? $inner : $load}]
    foreach edge {rise fall} {
      set slack [get_property $load slack_max_$edge]
      set arrival [get_property $source arrival_max_$edge]
      if {[timed $slack] && [timed $arrival] && ($worst eq "" || $arrival + $slack < $worst)} {
        set worst [expr {$arrival + $slack}]
      }
    }
  }
  return $worst
}

set inputs  [dict create]
set outputs [dict create]
set worst   ""
foreach block $::env(SYNTH_BLACKBOXES) {
  foreach cell [get_cells -hierarchical -filter "ref_name == $block"] {
    foreach pin [get_pins -of_objects $cell] {
      set port  [get_name $pin]
      set inner [get_pins -quiet -of_objects [get_nets -quiet [get_full_name $pin]] \
                   -filter "is_hierarchical == 0"]
      set arrival [worst_arrival $inner]
      if {$arrival eq ""} {
        continue
      }
      foreach inner_pin $inner {
        set slack [get_property $inner_pin slack_max]
        if {[timed $slack] && ($worst eq "" || $slack < $worst)} {
          set worst $slack
        }
      }
      if {[get_property $pin direction] eq "input"} {
        set delay [expr {$arrival + $margin}]
        if {[lsearch -exact [get_name [all_clocks]] $port] < 0 &&
            (![dict exists $inputs $port] || $delay > [dict get $inputs $port])} {
          dict set inputs $port $delay
        }
        continue
      }
      set outer [get_nets -of_objects $pin]
      set loads [get_pins -quiet -of_objects $outer -filter "is_hierarchical == 0"]
      set ports [get_ports -quiet -of_objects $outer]
      set required [worst_required $loads $ports [lindex $inner 0]]
      if {$required eq ""} {
        continue
      }
      set delay [expr {$period - $required + $margin}]
      if {![dict exists $outputs $port] || $delay > [dict get $outputs $port]} {
        dict set outputs $port $delay
      }
    }
  }
}
if {[dict size $inputs] == 0 || [dict size $outputs] == 0} {
  error "no timed pin of $::env(SYNTH_BLACKBOXES) in $top"
}

set file [open $::env(SPLIT_BUDGETS) w]
puts $file "# Port delays of $::env(SYNTH_BLACKBOXES) in $top, written by budget.tcl"
puts $file "set input_budgets {"
dict for {port delay} $inputs {
  puts $file [format "  %-24s %8.1f" [list $port] $delay]
}
puts $file "}"
puts $file "set output_budgets {"
dict for {port delay} $outputs {
  puts $file [format "  %-24s %8.1f" [list $port] $delay]
}
puts $file "}"
close $file
puts "budgets of [dict size $inputs] inputs and [dict size $outputs] outputs in $::env(SPLIT_BUDGETS)"
puts [format "worst setup slack at WC on the nets of the block's ports %.0f ps" $worst]
