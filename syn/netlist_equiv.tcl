# =============================================================================
# netlist_equiv.tcl : equivalence of two synthesized netlists
# =============================================================================

set top    $::env(CHT_TOP)
set gold   $::env(CHT_GOLD)
set gate   $::env(CHT_GATE)
set work   $::env(CHT_WORK)
if {![info exists ::env(FLOW_HOME)]} {
  set ::env(FLOW_HOME) /opt/orfs/flow
}
set library_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Cells with their Liberty functions, RAM macros as black boxes
proc read_netlist {netlist name} {
  upvar library_dir library_dir top top
  foreach library [glob $library_dir/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz \
                     $library_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib] {
    yosys read_liberty -ignore_miss_func $library
  }
  foreach library [glob $library_dir/fake{ram,regfile}*.lib] {
    yosys read_liberty -lib $library
  }
  yosys read_verilog $netlist
  yosys hierarchy -check -top $top
  yosys setattr -mod -unset keep_hierarchy
  yosys flatten -noscopeinfo
  yosys hierarchy -top $top
  yosys rename $top $name
  yosys design -stash $name
}

read_netlist $gold gold
read_netlist $gate gate

# Miter
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys miter -equiv -flatten gold gate miter
yosys hierarchy -top miter

# The asynchronous resets are modelled as synchronous ones, and every
# flip-flop of both sides starts at zero with rst_n left free. Undefined
# values of the cell models are taken as zero on both sides.
yosys async2sync
yosys dffunmap
yosys techmap
yosys opt -fast
yosys aigmap
yosys setundef -zero -init
yosys opt_clean
yosys stat
yosys write_aiger -zinit $work/miter.aig

# ABC proves the miter output constant, by CEC when no register is left
set result [exec yosys-abc -c "read_aiger $work/miter.aig; print_stats; dprove" 2>@1]
puts $result
if {[regexp -nocase {not equivalent|asserted|undecided|error} $result] ||
    ![regexp {UNSATISFIABLE|Networks are equivalent|Property proved} $result]} {
  error "equivalence of $gold and $gate not proven"
}
puts "EQUIVALENT $gold $gate"
