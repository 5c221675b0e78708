# =============================================================================
# sta.tcl : pre-layout timing of a synthesized netlist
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

# Resets are not buffered before placement, so their recovery and removal
# checks are left to the layout flow and only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Path summary
# -----------------------------------------------------------------------------
# Paths are read back from the JSON report, whose slacks are in seconds with
# four significant digits, so they are shown rounded to whole picoseconds.
# Logic depth counts the cells between the launching and capturing points.

package require json

# Paths of a JSON report. A warning that OpenSTA writes into the report
# (no common period of two clocks) is passed over.
proc read_checks {file_name} {
  set handle [open $file_name]
  set text [read $handle]
  close $handle
  set start [string first "\{\"checks\"" $text]
  if {$start < 0} {
    error "no path list in $file_name"
  }
  return [dict get [json::json2dict [string range $text $start end]] checks]
}

proc worst_checks {delay corner count {scope all}} {
  set file_name $::reports/synth_${delay}_[string tolower $corner]_$scope.json
  set limits [path_limits $scope]
  # Enough endpoints that the filter below still leaves count of them
  set fetch [expr {$scope in {input output} ? 100 * $count : $count}]
  report_checks -path_delay $delay -scenes $corner -group_path_count $fetch \
    -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack \
    {*}$limits -format json > $file_name
  set checks [read_checks $file_name]
  set data_checks [list]
  foreach check $checks {
    if {[dict get $check path_group] ne "asynchronous" && [in_scope $check $scope]} {
      lappend data_checks $check
    }
  }
  if {[llength $data_checks] < $count && [llength $checks] >= $fetch} {
    error "the worst $fetch $scope paths at $corner hold fewer than $count of that kind"
  }
  set data_checks [lsort -command compare_slack $data_checks]
  return [lrange $data_checks 0 [expr {$count - 1}]]
}

# Path kinds by start and end point. An input or output path is told apart
# by whether its other end is a port, so that RAM macro pins count as
# internal ends.
proc path_limits {scope} {
  switch -- $scope {
    all      { return [list] }
    internal { return [list -from [all_registers -clock_pins] -to [all_registers -data_pins]] }
    input    { return [list -from [all_inputs -no_clocks]] }
    output   { return [list -to [all_outputs]] }
    through  { return [list -from [all_inputs -no_clocks] -to [all_outputs]] }
  }
  error "unknown path scope $scope"
}

proc is_port {point} {
  return [expr {[string first / $point] < 0}]
}

proc in_scope {check scope} {
  set start_port [is_port [dict get $check startpoint]]
  set end_port   [is_port [dict get $check endpoint]]
  switch -- $scope {
    input   { return [expr {!$end_port}] }
    output  { return [expr {!$start_port}] }
    default { return 1 }
  }
}

proc compare_slack {left right} {
  return [expr {[dict get $left slack] < [dict get $right slack] ? -1 : 1}]
}

proc pin_instance {pin} {
  return [join [lrange [split $pin /] 0 end-1] /]
}

proc check_line {check} {
  set start_cell [pin_instance [dict get $check startpoint]]
  set end_cell   [pin_instance [dict get $check endpoint]]
  set cells      [list]
  foreach step [dict get $check source_path] {
    set cell [dict get $step instance]
    if {$cell ne "" && $cell ne $start_cell && $cell ne $end_cell &&
        [lsearch -exact $cells $cell] < 0} {
      lappend cells $cell
    }
  }
  return [format "%7.0f  %3d  %s -> %s" [expr {[dict get $check slack] * 1e12}] \
    [llength $cells] [dict get $check startpoint] [dict get $check endpoint]]
}

proc worst_slack_text {delay corner} {
  set check [lindex [worst_checks $delay $corner 1] 0]
  if {$check eq ""} {
    error "no constrained $delay path at $corner"
  }
  return [format "%.0f ps" [expr {[dict get $check slack] * 1e12}]]
}

# Pins of a kept module instance, and its own clock and data register pins
proc boundary_pins {instance patterns} {
  set pins [list]
  foreach pattern $patterns {
    set found [get_pins -quiet $instance/$pattern]
    if {[llength $found] == 0} {
      error "no pin $instance/$pattern in the netlist"
    }
    lappend pins {*}$found
  }
  return $pins
}

proc instance_registers {instance {pattern *}} {
  set clock_pins [list]
  set data_pins  [list]
  foreach pin [all_registers -clock_pins] {
    if {[string match $instance/$pattern [get_full_name $pin]]} {
      lappend clock_pins $pin
    }
  }
  foreach pin [all_registers -data_pins] {
    if {[string match $instance/$pattern [get_full_name $pin]]} {
      lappend data_pins $pin
    }
  }
  if {[llength $clock_pins] == 0 || [llength $data_pins] == 0} {
    error "no register $pattern found in $instance"
  }
  return [list $clock_pins $data_pins]
}

# Worst data path through the given pins, or within other limits
proc through_check {delay corner pins {limits {}}} {
  if {[llength $pins] > 0} {
    lappend limits -through $pins
  }
  set file_name $::reports/synth_boundary.json
  report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack {*}$limits -format json > $file_name
  set checks [read_checks $file_name]
  set data_checks [list]
  foreach check $checks {
    if {[dict get $check path_group] ne "asynchronous"} {
      lappend data_checks $check
    }
  }
  if {[llength $data_checks] == 0} {
    error "no constrained $delay path at $corner within $limits"
  }
  return [lindex [lsort -command compare_slack $data_checks] 0]
}

# Every path from one clock to the other, one per endpoint and path group
proc crossing_checks {delay corner from to} {
  set file_name $::reports/synth_crossing_${delay}_[string tolower $corner]_${from}_${to}.json
  report_checks -path_delay $delay -scenes $corner -from [get_clocks $from] -to [get_clocks $to] \
    -group_path_count 100000 -endpoint_path_count 1 -format json > $file_name
  return [read_checks $file_name]
}

# Register name without its bit index and cell suffix
proc register_name {pin} {
  set name [pin_instance $pin]
  regsub {(\\?\[[0-9]+\\?\])*\$.*$} $name {} name
  return $name
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

set cell_count  0
set macro_count 0
set cell_area   0.0
set macro_kinds [dict create]

# The whole block keeps its hierarchy, so only leaf cells are counted
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set lib_cell [get_lib_cells -of_objects $cell]
  incr cell_count
  set lib_name [get_name $lib_cell]
  if {[string match fake* $lib_name]} {
    incr macro_count
    dict incr macro_kinds $lib_name
  }
  set cell_area [expr {$cell_area + [get_property $lib_cell area]}]
}

set summary [open $reports/synth_summary.txt w]
puts $summary "design            $top ($::env(CHT_BUILD) build)"
puts $summary "cells             $cell_count"
puts $summary "RAM macros        $macro_count"
foreach kind [lsort [dict keys $macro_kinds]] {
  puts $summary [format "  %-22s  %d" $kind [dict get $macro_kinds $kind]]
}
puts $summary [format "area              %.1f um^2" $cell_area]
foreach corner $::env(CORNERS) {
  puts $summary [format "setup WNS %-3s     %s" $corner [worst_slack_text max $corner]]
  puts $summary [format "hold WNS %-3s      %s" $corner [worst_slack_text min $corner]]
}
puts $summary "worst setup paths at WC (slack ps, depth, start -> end)"
foreach check [worst_checks max WC 3] {
  puts $summary [check_line $check]
}
puts $summary "worst register-to-register setup paths at WC"
foreach check [worst_checks max WC 3 internal] {
  puts $summary [check_line $check]
}
foreach {scope title} {
  input   "input-to-register"
  output  "register-to-output"
  through "input-to-output"
} {
  puts $summary "worst $title setup paths at WC"
  set checks [worst_checks max WC 3 $scope]
  if {[llength $checks] == 0} {
    puts $summary "  none"
  }
  foreach check $checks {
    puts $summary [check_line $check]
  }
}
puts $summary "worst hold paths at BC (slack ps, depth, start -> end)"
foreach check [worst_checks min BC 3] {
  puts $summary [check_line $check]
}

# Paths between clk and pclk
# A path between the clocks that is not under a max delay exception of the
# SDC (path group "path delay") is timed by a clock relation that has no
# meaning between these clocks, so the run fails after its reports.
set crossing_strays 0
if {[llength [get_clocks -quiet pclk]] > 0} {
  puts $summary "clock crossing setup paths at WC (endpoints, worst slack ps, register)"
  foreach {from to} {pclk clk clk pclk} {
    set names [dict create]
    foreach check [crossing_checks max WC $from $to] {
      set slack [expr {[dict get $check slack] * 1e12}]
      if {[dict get $check path_group] ne "path delay"} {
        incr crossing_strays
        puts $summary "  stray [check_line $check]"
        continue
      }
      set name [register_name [dict get $check endpoint]]
      if {![dict exists $names $name]} {
        dict set names $name [list 0 $slack]
      }
      lassign [dict get $names $name] count worst
      dict set names $name [list [incr count] [expr {min($worst, $slack)}]]
    }
    set total 0
    set worst_all ""
    foreach name [lsort [dict keys $names]] {
      lassign [dict get $names $name] count worst
      incr total $count
      if {$worst_all eq "" || $worst < $worst_all} {
        set worst_all $worst
      }
    }
    if {$total == 0} {
      error "no bounded path from $from to $to"
    }
    puts $summary [format "  %4d  %7.0f  %s to %s" $total $worst_all $from $to]
    foreach name [lsort [dict keys $names]] {
      lassign [dict get $names $name] count worst
      puts $summary [format "    %4d  %7.0f  %s" $count $worst $name]
    }
  }
  foreach {from to} {pclk clk clk pclk} {
    set hold_count [llength [crossing_checks min BC $from $to]]
    puts $summary [format "clock crossing hold paths at BC, %s to %s  %d" $from $to $hold_count]
  }
}

# Unit boundaries of the whole block that the unit runs cannot judge
flush $summary
if {$top eq "cht_tm"} {
  foreach {title instance pattern} {
    "calendar release_entry"          u_calendar  release_entry*
    "calendar lookahead"              u_calendar  lookahead*
    "transmission selection inputs"   u_tx_select {enable csr* now* sync_time* tq_* dequeue_ready mac_bytes*
                                                   frame_sent* port_allow*}
    "transmission selection outputs"  u_tx_select {dequeue_valid dequeue\[* gate_bank* hold_request*}
  } {
    set pins [boundary_pins $instance $pattern]
    puts $summary "worst paths through $title (slack ps, depth, start -> end)"
    puts $summary "  setup WC [check_line [through_check max WC $pins]]"
    puts $summary "  hold BC  [check_line [through_check min BC $pins]]"
  }
  set tx_registers [instance_registers u_tx_select]
  puts $summary "worst register-to-register setup path within transmission selection at WC"
  puts $summary [check_line [through_check max WC {} \
    [list -from [lindex $tx_registers 0] -to [lindex $tx_registers 1]]]]

  # Scan phase copies of the calendar, one per slot group
  set phase_clocks [lindex [instance_registers u_calendar *phase_q*] 0]
  puts $summary "calendar scan phase flip-flops [llength $phase_clocks]"
  puts $summary "worst paths from the calendar's scan phase (slack ps, depth, start -> end)"
  puts $summary "  setup WC [check_line [through_check max WC {} [list -from $phase_clocks]]]"
  puts $summary "  hold BC  [check_line [through_check min BC {} [list -from $phase_clocks]]]"
}
close $summary

report_checks -path_delay max -scenes WC -group_path_count 3 \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} \
  -format full > $reports/synth_setup_wc.rpt
report_checks -path_delay max -scenes WC -group_path_count 3 \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} \
  -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format full > $reports/synth_setup_wc_internal.rpt
report_checks -path_delay min -scenes BC -group_path_count 3 \
  -endpoint_path_count 1 -sort_by_slack -fields {fanout cap slew} \
  -format full > $reports/synth_hold_bc.rpt
report_check_types -scenes WC -max_slew -max_capacitance -max_fanout -violators \
  > $reports/synth_drv_wc.rpt

if {$crossing_strays > 0} {
  error "$crossing_strays paths between clk and pclk have no crossing bound"
}
