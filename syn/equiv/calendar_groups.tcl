# =============================================================================
# calendar_groups.tcl : slot groups of the calendar against flat slots
# =============================================================================

set gold_dir $::env(CHT_GOLD)
set gate_dir $::env(CHT_GATE)
if {![info exists ::env(FLOW_HOME)]} {
  set ::env(FLOW_HOME) /opt/orfs/flow
}

# 64 slots, the least that holds two groups of 32
set groups  2
set members 32

# Files of one revision, from its own file lists
proc source_files {dir} {
  set files [list]
  set lists [list $dir/rtl/calendar/calendar.f $dir/rtl/common/syn.f]
  while {[llength $lists] > 0} {
    set name [lindex $lists 0]
    set lists [lrange $lists 1 end]
    set handle [open $name]
    foreach line [split [read $handle] "\n"] {
      set line [string trim $line]
      if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
        continue
      }
      if {[lindex $line 0] eq "-f"} {
        lappend lists $dir/[lindex $line 1]
      } else {
        lappend files $dir/$line
      }
    }
    close $handle
  }
  lappend files $dir/syn/cht_reduced_pkg.sv
  return $files
}

# The record RAM macros stay black boxes. Both revisions drive them from
# matched signals, so the proof takes each pair as one macro.
proc load {dir name} {
  yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
  yosys read_slang -D SYNTHESIS --ignore-assertions --compat=vcs --top cht_calendar \
    -G CFG=cht_reduced_pkg::CALENDAR {*}[source_files $dir]
  yosys hierarchy -check -top cht_calendar
  yosys proc
  yosys flatten -noscopeinfo
  yosys memory_map
  yosys opt_clean
  yosys async2sync
  yosys rename cht_calendar $name
  yosys design -stash $name
}

load $gold_dir gold
load $gate_dir gate

# =============================================================================
# Register map
# =============================================================================
# Every slot register of the flat revision is named again as the slice that
# its group holds, so that equiv_make pairs the registers one to one.

yosys design -load gold
yosys cd gold
foreach {register width} {valid_q 1 due_q 1 busy_q 1 passed_q 1 head_mark_q 1 check_q 1 \
                            key_q 32 rank_q 3} {
  for {set group 0} {$group < $groups} {incr group} {
    set low  [expr {$group * $members * $width}]
    set high [expr {$low + $members * $width - 1}]
    set name "g_group\[$group\].u_group.$register"
    yosys add -wire $name [expr {$members * $width}]
    yosys connect -set "\\$name" "$register\[$high:$low\]"
  }
}
yosys cd
yosys design -stash gold

# =============================================================================
# Proof
# =============================================================================
# Every matched signal must follow from the matched registers of the cycle
# before, which proves the two revisions equal from any state in which the
# matched registers agree, the state after reset included.

yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 1 -ignore-unknown-cells
yosys equiv_induct -seq 1 -ignore-unknown-cells
yosys equiv_status -assert
