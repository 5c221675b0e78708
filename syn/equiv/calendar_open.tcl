# =============================================================================
# calendar_open.tcl : per-group check gate copies against one gate
# =============================================================================

set gold_dir $::env(CHT_GOLD)
set gate_dir $::env(CHT_GATE)
if {![info exists ::env(FLOW_HOME)]} {
  set ::env(FLOW_HOME) /opt/orfs/flow
}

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
# Proof
# =============================================================================
# The gate copies of the later revision have no register to pair with, but
# each group's check_open pin is paired. equiv_simple follows an unpaired
# copy back through its flip-flop to the paired signals of the cycle before,
# so every paired signal, the pins among them, must follow from the paired
# signals of the cycle before. This proves the two revisions equal from any
# state in which the paired signals agree. The state after reset is one,
# because every copy resets open, as the gate of the earlier revision is
# with the turn set and the check FIFO and the pipeline empty.

yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 1 -ignore-unknown-cells
yosys equiv_induct -seq 1 -ignore-unknown-cells
yosys equiv_status -assert
