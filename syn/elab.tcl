# =============================================================================
# elab.tcl : Yosys elaboration with latch, loop and driver checks
# =============================================================================

set build $::env(CHT_BUILD)
if {![info exists ::env(FLOW_HOME)]} {
  set ::env(FLOW_HOME) /opt/orfs/flow
}
set define [expr {$build eq "small" ? "CHT_BUILD_SMALL" : "CHT_BUILD_LARGE"}]

set files [list]
foreach list {rtl/cht_tm.f rtl/common/syn.f} {
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line ne "" && [string index $line 0] ne "#"} {
      lappend files $line
    }
  }
  close $handle
}

# Memory macros are black boxes here
set macros {fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64
            fakeram7_128x64 fakeram7_64x256 fakeregfile_128x64}
foreach macro $macros {
  yosys read_liberty -lib $::env(FLOW_HOME)/platforms/asap7/lib/NLDM/$macro.lib
}

yosys read_slang -D SYNTHESIS -D $define --top cht_tm {*}$files
yosys hierarchy -check -top cht_tm
yosys proc
yosys opt_clean

# Latches: none is intended anywhere in the design
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Undriven, multiply driven and combinational loops
yosys check -assert

yosys log "elab $build: no latch, no loop, no undriven or multiply driven net"
