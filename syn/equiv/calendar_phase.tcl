# =============================================================================
# calendar_phase.tcl : per-group scan phase copies against one phase
# =============================================================================

set gold_dir $::env(CHT_GOLD)
set gate_dir $::env(CHT_GATE)
if {![info exists ::env(FLOW_HOME)]} {
  set ::env(FLOW_HOME) /opt/orfs/flow
}

# 64 slots in 2 groups, scanned by 8 lanes in 8 phases
set groups  2
set phase_w 3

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
# paired signals, so the proof takes each pair as one macro.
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
# The single phase register of the earlier revision is renamed, and phase_q
# is formed again as one copy of it per group, so that equiv_make pairs each
# copy of the later revision with the register it replaces.

yosys design -load gold
yosys cd gold
yosys select -assert-count 1 w:phase_q
yosys rename phase_q phase_single_q
yosys add -wire phase_q [expr {$groups * $phase_w}]
for {set group 0} {$group < $groups} {incr group} {
  set low  [expr {$group * $phase_w}]
  set high [expr {$low + $phase_w - 1}]
  yosys connect -set "phase_q\[$high:$low\]" phase_single_q
}
yosys cd
yosys design -stash gold

# =============================================================================
# Proof
# =============================================================================
# Every paired signal must follow from the paired registers of the cycle
# before, which proves the two revisions equal from any state in which the
# paired registers agree, the state after reset included.

yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 1 -ignore-unknown-cells
yosys equiv_induct -seq 1 -ignore-unknown-cells
yosys equiv_status -assert
