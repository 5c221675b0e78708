# =============================================================================
# tx_select_ports.tcl : per-port modules of transmission selection
# =============================================================================

set gold_dir $::env(CHT_GOLD)
set gate_dir $::env(CHT_GATE)

# 2 ports, because the revision before the change does not elaborate at 1
set ports 2

# Files of one revision, from its own file lists
proc source_files {dir} {
  set files [list]
  set lists [list $dir/rtl/tx_select/tx_select.f $dir/rtl/common/syn.f]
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

proc wire_exists {name} {
  set report /tmp/cht_equiv_[pid].txt
  yosys tee -q -o $report select -count "w:$name"
  set handle [open $report]
  set text [read $handle]
  close $handle
  file delete $report
  return [expr {[regexp {(\d+) objects} $text -> count] && $count > 0}]
}

# A register without reset whose data input is a constant is replaced by
# that constant, as synthesis does. This clears the unused port bits of the
# dequeue request, which the later revision compares and the earlier one
# drops. The enables then go back to multiplexers, so that every hold path
# reads the named register and not the flip-flop's own output.
proc load {dir name} {
  yosys read_slang -D SYNTHESIS --ignore-assertions --compat=vcs --top cht_tx_select \
    -G CFG=cht_reduced_pkg::TX_SELECT {*}[source_files $dir]
  yosys hierarchy -check -top cht_tx_select
  yosys proc
  yosys flatten -noscopeinfo
  yosys memory_map
  yosys opt_clean
  yosys opt_dff t:\$dff
  yosys opt_dff t:\$dffe
  yosys dffunmap
  yosys opt_clean
  yosys async2sync
  yosys rename cht_tx_select $name
  yosys design -stash $name
}

load $gold_dir gold
load $gate_dir gate

# =============================================================================
# Register map
# =============================================================================
# Every per-port register of the earlier revision is named again as the
# slice that its port module holds. The list gives the name, its scope in
# the earlier revision and the width of one port.

set per_port {
  free_fraction    {}       16   free_time         {}       32
  hold_count       {}       4    outstanding       {}       17
  port_open        {}       1    projected_ns      {}       32
  projected_slack  {}       16
  budget_current   u_gate.  16   budget_start      u_gate.  32
  budget_upcoming  u_gate.  16   budget_view       u_gate.  25
  current          u_gate.  79   fetch             u_gate.  7
  fetch_pending    u_gate.  1    final_view        u_gate.  25
  fits             u_gate.  8    in_flight         u_gate.  1
  remain_current   u_gate.  16   remain_rate       u_gate.  16
  remain_start     u_gate.  32   remain_upcoming   u_gate.  16
  remain_view      u_gate.  25   snap_current_end  u_gate.  32
  snap_lead_time   u_gate.  32   snap_rate         u_gate.  16
  snap_upcoming_end u_gate. 32   snap_view         u_gate.  25
  start_time       u_gate.  64   state             u_gate.  2
  upcoming         u_gate.  79   upcoming_valid    u_gate.  1
  credit           u_shaper. 272 deficit           u_shaper. 144
  pointer          u_shaper. 3
}

yosys design -load gold
yosys cd gold
foreach {register scope width} $per_port {
  if {![wire_exists $scope$register]} {
    puts "not in the earlier revision: $scope$register"
    continue
  }
  for {set port 0} {$port < $ports} {incr port} {
    set low [expr {$port * $width}]
    # An unpacked array keeps its element 0 in the top bits
    if {$register eq "start_time"} {
      set low [expr {($ports - 1 - $port) * $width}]
    }
    set high [expr {$low + $width - 1}]
    set name "g_port\[$port\].u_port.$scope$register"
    yosys add -wire $name $width
    yosys connect -set "\\$name" "\\$scope$register\[$high:$low\]"
  }
}
yosys cd
yosys design -stash gold

# The list fetch arbiter and read registers moved from the gate engine to the
# top, and take their earlier names
yosys design -load gate
yosys cd gate
foreach register {fetched fetched_port fetched_valid read_port_q read_valid_q sync_q sync_valid_q \
                  u_fetch_arb.priority_mask} {
  yosys rename "\\$register" "\\u_gate.$register"
}
yosys cd
yosys design -stash gate

# The later revision's top wires of these names only repeat the outputs of
# its port modules, so these registers are paired under the port names alone
set blacklist [open tx_select_blacklist.txt w]
puts $blacklist [join {free_fraction free_time outstanding port_open projected_ns projected_slack} "\n"]
close $blacklist

# =============================================================================
# Proof
# =============================================================================
# Every paired signal must follow from the paired registers of up to four
# cycles before, which proves the two revisions equal from every state in
# which the paired registers agree, the state after reset included. A charge
# is taken to the port of its queue index in the earlier revision and to
# its port field in the later one, and these agree once the request has
# passed from the dequeue register through issued to sized, three cycles.
#
# The budgets of the gate engine are products of paired registers, and SAT
# does not settle two copies of a multiplier. They are proved last. Once
# every other pair is proved, the later revision reads the earlier one's
# signals in their place, so that opt_merge makes the two multipliers one.

yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make -blacklist tx_select_blacklist.txt gold gate equiv
yosys hierarchy -top equiv

set budgets {}
for {set port 0} {$port < $ports} {incr port} {
  foreach register {budget_current budget_upcoming} {
    lappend budgets "w:g_port\[$port\].u_port.u_gate.$register" %ci1:+\$equiv
  }
}
yosys select -set budgets {*}$budgets
yosys select -set others t:\$equiv @budgets %d

yosys equiv_simple -seq 4 @others
yosys equiv_induct -seq 4 * t:\$equiv %d @others %u
yosys equiv_status -assert @others
yosys equiv_remove -gold @others
yosys opt_merge
yosys equiv_simple -seq 4
yosys equiv_status -assert
