# =============================================================================
# macros.tcl : RAM macro count of a unit from its elaboration
# =============================================================================

set unit  $::env(CHT_UNIT)
set build $::env(CHT_BUILD)
if {![info exists ::env(FLOW_HOME)]} {
  set ::env(FLOW_HOME) /opt/orfs/flow
}
set define [expr {$build eq "small" ? "CHT_BUILD_SMALL" : "CHT_BUILD_LARGE"}]

# File lists as in config.mk
if {$unit eq "cht_tm"} {
  set lists {rtl/cht_tm.f rtl/common/syn.f}
} else {
  set directory [string range $unit 4 end]
  set lists [list rtl/$directory/$directory.f rtl/common/syn.f]
}
set files [list]
proc add_list {name} {
  upvar files files
  set handle [open $name]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[lindex $line 0] eq "-f"} {
      add_list [lindex $line 1]
    } else {
      lappend files $line
    }
  }
  close $handle
}
foreach list $lists {
  add_list $list
}

# Every macro of the PDK is a black box
set libraries [glob $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/fake{ram,regfile}*.lib]
foreach library $libraries {
  yosys read_liberty -lib $library
}

set parameters [list]
if {$unit ne "cht_tm" && $build eq "small"} {
  lappend parameters -G CFG=cht_pkg::CHT_SMALL
}
yosys read_slang -D SYNTHESIS -D $define --keep-hierarchy --top $unit {*}$parameters {*}$files
yosys hierarchy -top $unit
yosys flatten

# One line per macro kind, then the total
set total 0
foreach library [lsort $libraries] {
  set macro [file rootname [file tail $library]]
  set report /tmp/cht_macros_[pid].txt
  yosys tee -q -o $report select -count t:$macro
  set handle [open $report]
  set text [read $handle]
  close $handle
  file delete $report
  if {![regexp {(\d+) objects} $text -> count]} {
    error "no macro count for $macro in: $text"
  }
  if {$count > 0} {
    puts "macros $unit $build $macro $count"
  }
  incr total $count
}
puts "macros $unit $build total $total"
