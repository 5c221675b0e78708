# =============================================================================
# route_sta.tcl : timing and routing checks of a routed block
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

set reports $::env(REPORTS_DIR)
set_propagated_clock [all_clocks]

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------
# The route target ends before the flow's final report, so the routed wires
# are extracted here with the platform's OpenRCX rules.

define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal net with two or more terminals and no wire is unrouted

set block [ord::get_db_block]
set unrouted [list]
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals >= 2 && [$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

# -----------------------------------------------------------------------------
# Hard macro boundary
# -----------------------------------------------------------------------------
# Paths through a hard macro are timed through its model of each corner. A
# corner without a constrained path through the macro's pins has no model
# of it, so the run fails there, before the summary is written.

set macro_lines [list]
if {[env_var_exists_and_non_empty SYNTH_BLACKBOXES]} {
  set boundary [list]
  foreach master $::env(SYNTH_BLACKBOXES) {
    foreach cell [get_cells -hierarchical -filter "ref_name == $master"] {
      lappend boundary {*}[get_pins -of_objects $cell]
    }
  }
  if {[llength $boundary] == 0} {
    error "no instance of $::env(SYNTH_BLACKBOXES)"
  }
  foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
      set path [lindex [find_timing_paths -through $boundary -path_delay $delay -scenes $corner \
        -group_path_count 1] 0]
      if {$path eq ""} {
        error "no $check path through $::env(SYNTH_BLACKBOXES) at $corner"
      }
      lappend macro_lines [format "macro %-5s %-3s wns   %.1f" $check $corner [get_property $path slack]]
    }
    set name [string tolower $corner]
    report_checks -path_delay max -scenes $corner -through $boundary -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout cap slew} -format full_clock \
      > $reports/route_macro_setup_$name.rpt
    report_checks -path_delay min -scenes $corner -through $boundary -group_path_count 5 \
      -endpoint_path_count 1 -fields {fanout cap slew} -format full_clock \
      > $reports/route_macro_hold_$name.rpt
  }
}

# -----------------------------------------------------------------------------
# Slack by corner
# -----------------------------------------------------------------------------

set summary [open $reports/route_timing.txt w]
puts $summary "parasitics       openrcx"
puts $summary "unrouted_nets    [llength $unrouted]"
foreach name [lrange $unrouted 0 9] {
  puts $summary "unrouted_net     $name"
}

foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $delay]
    set total [sta::total_negative_slack_scene_cmd $scene $delay]
    puts $summary [format "%-5s %-3s wns   %s" $check $corner [sta::format_time $worst 1]]
    puts $summary [format "%-5s %-3s tns   %s" $check $corner [sta::format_time $total 1]]
  }
}

foreach line $macro_lines {
  puts $summary $line
}
close $summary

foreach corner $::env(CORNERS) {
  set name [string tolower $corner]
  report_checks -path_delay max -scenes $corner -group_path_count 5 \
    -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} \
    -format full_clock > $reports/route_setup_$name.rpt
  report_checks -path_delay min -scenes $corner -group_path_count 5 \
    -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} \
    -format full_clock > $reports/route_hold_$name.rpt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $reports/route_drv.rpt
