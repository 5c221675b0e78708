# =============================================================================
# violators.tcl : setup violators of a synthesized netlist
# =============================================================================

set top     $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)

# -----------------------------------------------------------------------------
# Libraries, netlist and constraints
# -----------------------------------------------------------------------------

define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

read_verilog $results/1_2_yosys.v
link_design $top
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0

package require json

# -----------------------------------------------------------------------------
# Checks
# -----------------------------------------------------------------------------

proc max_checks {name args} {
  set file_name $::reports/violators_$name.json
  report_checks -path_delay max -scenes WC -endpoint_path_count 1 {*}$args \
    -format json > $file_name
  set handle [open $file_name]
  set checks [dict get [json::json2dict [read $handle]] checks]
  close $handle
  return $checks
}

proc slack_ps {check} {
  return [format "%.0f" [expr {[dict get $check slack] * 1e12}]]
}

proc depth {check} {
  set start_cell [join [lrange [split [dict get $check startpoint] /] 0 end-1] /]
  set end_cell   [join [lrange [split [dict get $check endpoint] /] 0 end-1] /]
  set cells [dict create]
  foreach step [dict get $check source_path] {
    set cell [dict get $step instance]
    if {$cell ne "" && $cell ne $start_cell && $cell ne $end_cell} {
      dict set cells $cell 1
    }
  }
  return [dict size $cells]
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# Endpoints are grouped by name with their indices replaced by *. Paths
# through the pins of VIOLATORS_THROUGH are then set false, so that the worst
# path apart from them is shown.

set summary [open $reports/synth_violators.txt w]
set starts [dict create]
set ends   [dict create]
set count  0
foreach check [max_checks all -slack_max 0 -group_path_count 1000000] {
  if {[dict get $check path_group] eq "asynchronous"} {
    continue
  }
  incr count
  dict incr starts [dict get $check startpoint]
  dict incr ends [regsub -all {\[[0-9]+\]} [dict get $check endpoint] {[*]}]
}
puts $summary "setup violating endpoints at WC  $count"
puts $summary "by startpoint"
foreach start [lsort [dict keys $starts]] {
  puts $summary [format "  %6d  %s" [dict get $starts $start] $start]
}
puts $summary "by endpoint"
foreach end [lsort [dict keys $ends]] {
  puts $summary [format "  %6d  %s" [dict get $ends $end] $end]
}

set patterns [expr {[info exists ::env(VIOLATORS_THROUGH)] ? $::env(VIOLATORS_THROUGH) : ""}]
if {$patterns ne ""} {
  set pins [list]
  foreach pattern $patterns {
    set found [get_pins -quiet $pattern]
    if {[llength $found] == 0} {
      error "no pin $pattern in the netlist"
    }
    lappend pins {*}$found
  }
  set_false_path -through $pins
  puts $summary "worst register-to-register paths apart from [llength $pins] pins of $patterns"
  foreach check [max_checks apart -group_path_count 3 -sort_by_slack \
                   -from [all_registers -clock_pins] -to [all_registers -data_pins]] {
    puts $summary [format "  %7s  %3d  %s -> %s" [slack_ps $check] [depth $check] \
      [dict get $check startpoint] [dict get $check endpoint]]
  }
}
close $summary
