# =============================================================================
# restructure_equiv.tcl : restructured unit against its earlier revision
# =============================================================================

proc argument {name {default ""}} {
  if {[info exists ::env($name)]} {
    return $::env($name)
  }
  return $default
}

# Arguments, set by syn/Makefile
set gold_dir    [argument CHT_GOLD]
set gate_dir    [argument CHT_GATE]
set run_name    [argument CHT_NAME]
set top         [argument CHT_TOP]
set lists       [argument CHT_LISTS]
set extra_files [argument CHT_FILES]
set parameters  [argument CHT_PARAMS]
set black_boxes [argument CHT_BLACK_BOXES]
set memory_map  [argument CHT_MEMORY_MAP 1]
set const_flops [argument CHT_CONST_FLOPS 0]
set copies      [argument CHT_COPIES 0]
set copy_scope  [argument CHT_COPY_SCOPE]
set slices      [argument CHT_SLICES]
set slices_down [argument CHT_SLICES_DOWN]
set repeats     [argument CHT_REPEATS]
set renames     [argument CHT_RENAMES]
set differences [argument CHT_DIFFERENCES]
set sums        [argument CHT_SUMS]
set blacklist   [argument CHT_BLACKLIST]
set depth       [argument CHT_DEPTH 1]
set last        [argument CHT_LAST]

foreach required {gold_dir gate_dir run_name top lists} {
  if {[set $required] eq ""} {
    error "restructure_equiv.tcl: $required not given"
  }
}
if {([llength $slices] > 0 || [llength $repeats] > 0) && $copies < 1} {
  error "restructure_equiv.tcl: a register map needs CHT_COPIES"
}
if {[llength $differences] % 4 != 0} {
  error "restructure_equiv.tcl: a difference needs a register, a width and two signals"
}
if {[llength $sums] % 4 != 0} {
  error "restructure_equiv.tcl: a sum needs a register, a width and two signals"
}
if {[llength $slices] > 0 && $copy_scope eq ""} {
  error "restructure_equiv.tcl: slices need CHT_COPY_SCOPE"
}

# Black boxes are unknown cells to the proof passes
set unknown_cells [expr {[llength $black_boxes] > 0 ? "-ignore-unknown-cells" : ""}]

# =============================================================================
# Load
# =============================================================================

# Files of one revision, from its own file lists
proc source_files {dir} {
  global lists extra_files
  set files [list]
  set pending [list]
  foreach list $lists {
    lappend pending $dir/$list
  }
  while {[llength $pending] > 0} {
    set name [lindex $pending 0]
    set pending [lrange $pending 1 end]
    set handle [open $name]
    foreach line [split [read $handle] "\n"] {
      set line [string trim $line]
      if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
        continue
      }
      if {[lindex $line 0] eq "-f"} {
        lappend pending $dir/[lindex $line 1]
      } else {
        lappend files $dir/$line
      }
    }
    close $handle
  }
  foreach file $extra_files {
    lappend files $dir/$file
  }
  return $files
}

# A black box of one revision is driven from paired signals, so the proof
# takes it and its twin as one macro.
#
# A register without reset whose data input is a constant is replaced by
# that constant when CHT_CONST_FLOPS is set, as synthesis does. The enables
# then go back to multiplexers, so that every hold path reads the named
# register and not the flip-flop's own output.
proc load {dir name} {
  global top parameters black_boxes memory_map const_flops
  foreach library $black_boxes {
    yosys read_liberty -lib $library
  }
  set overrides [list]
  foreach parameter $parameters {
    lappend overrides -G $parameter
  }
  yosys read_slang -D SYNTHESIS --ignore-assertions --compat=vcs --top $top \
    {*}$overrides {*}[source_files $dir]
  yosys hierarchy -check -top $top
  yosys proc
  yosys flatten -noscopeinfo
  if {$memory_map} {
    yosys memory_map
  }
  yosys opt_clean
  if {$const_flops} {
    yosys opt_dff t:\$dff
    yosys opt_dff t:\$dffe
    yosys dffunmap
    yosys opt_clean
  }
  yosys async2sync
  yosys rename $top $name
  yosys design -stash $name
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

load $gold_dir gold
load $gate_dir gate

# =============================================================================
# Register map
# =============================================================================
# A register of the earlier revision that the later one holds in copies is
# named again as the slice of each copy, and a register that the later one
# repeats in every copy is formed again from repeats of itself, so that
# equiv_make pairs the registers one to one.

if {[llength $slices] > 0 || [llength $repeats] > 0} {
  yosys design -load gold
  yosys cd gold

  # Slices, less those that the clean-up removed from the earlier revision
  foreach {register width} $slices {
    if {![wire_exists $register]} {
      puts "not in the earlier revision: $register"
      continue
    }
    for {set copy 0} {$copy < $copies} {incr copy} {
      set low [expr {$copy * $width}]
      # An unpacked array keeps its element 0 in the top bits
      if {$register in $slices_down} {
        set low [expr {($copies - 1 - $copy) * $width}]
      }
      set high [expr {$low + $width - 1}]
      set name "[format $copy_scope $copy]$register"
      yosys add -wire $name $width
      yosys connect -set "\\$name" "\\$register\[$high:$low\]"
    }
  }

  # Repeats
  foreach {register width} $repeats {
    regsub {(_q)?$} $register {_single\1} single
    yosys select -assert-count 1 w:$register
    yosys rename $register $single
    yosys add -wire $register [expr {$copies * $width}]
    for {set copy 0} {$copy < $copies} {incr copy} {
      set low  [expr {$copy * $width}]
      set high [expr {$low + $width - 1}]
      yosys connect -set "$register\[$high:$low\]" $single
    }
  }

  yosys cd
  yosys design -stash gold
}

# Registers that moved, under their earlier names
if {[llength $renames] > 0} {
  yosys design -load gate
  yosys cd gate
  foreach {later earlier} $renames {
    yosys rename "\\$later" "\\$earlier"
  }
  yosys cd
  yosys design -stash gate
}

# =============================================================================
# Differences
# =============================================================================
# A register of the later revision that keeps the difference or the sum of
# two signals of the earlier one is paired with that value, formed on the
# earlier side under the register's name. A sum may add a narrower signal. The pair is proved like any other, so the
# relation is shown from the pairs of the cycles before and never assumed.
# No command adds a cell to a loaded module, so the earlier revision passes
# through RTLIL text, which gains one $sub or $add cell for each.

if {[llength $differences] > 0 || [llength $sums] > 0} {
  yosys design -load gold
  set rtlil_file ${run_name}_gold.il
  yosys write_rtlil $rtlil_file
  set handle [open $rtlil_file]
  set lines [split [read $handle] "\n"]
  close $handle

  # Widths as the RTLIL text declares them
  proc wire_width {lines name} {
    foreach line $lines {
      if {[regexp {^  wire (.* )?(\S+)$} $line -> options wire] && $wire eq "\\$name"} {
        if {[regexp {width (\d+)} $options -> width]} {
          return $width
        }
        return 1
      }
    }
    return 0
  }

  set cells [list]
  set index 0
  set terms [list]
  foreach {register width first second} $differences {
    lappend terms sub $register $width $first $second
  }
  foreach {register width first second} $sums {
    lappend terms add $register $width $first $second
  }
  foreach {operator register width first second} $terms {
    if {[wire_width $lines $register] != 0} {
      error "restructure_equiv.tcl: already in the earlier revision: $register"
    }
    set widths [list]
    foreach signal [list $first $second] {
      set signal_width [wire_width $lines $signal]
      if {$signal_width == 0 || $signal_width > $width
          || ($operator eq "sub" && $signal_width != $width)} {
        error "restructure_equiv.tcl: no wire $signal of $width bits in the earlier revision"
      }
      lappend widths $signal_width
    }
    lappend cells "  wire width $width \\$register"
    lappend cells "  cell \$$operator \$cht_${operator}_$index"
    foreach parameter {A_SIGNED B_SIGNED} {
      lappend cells "    parameter \\$parameter 0"
    }
    lappend cells "    parameter \\A_WIDTH [lindex $widths 0]"
    lappend cells "    parameter \\B_WIDTH [lindex $widths 1]"
    lappend cells "    parameter \\Y_WIDTH $width"
    lappend cells "    connect \\A \\$first"
    lappend cells "    connect \\B \\$second"
    lappend cells "    connect \\Y \\$register"
    lappend cells "  end"
    incr index
  }

  # Before the end of module gold
  set start [lsearch -exact $lines "module \\gold"]
  if {$start < 0} {
    error "restructure_equiv.tcl: module gold not found in $rtlil_file"
  }
  set end [lsearch -exact -start $start $lines "end"]
  set lines [concat [lrange $lines 0 [expr {$end - 1}]] $cells [lrange $lines $end end]]
  set handle [open $rtlil_file w]
  puts -nonewline $handle [join $lines "\n"]
  close $handle

  yosys design -reset
  yosys read_rtlil $rtlil_file
  yosys design -stash gold
}

# Signals left unpaired
set blacklist_option [list]
if {[llength $blacklist] > 0} {
  set blacklist_file ${run_name}_blacklist.txt
  set handle [open $blacklist_file w]
  puts $handle [join $blacklist "\n"]
  close $handle
  set blacklist_option [list -blacklist $blacklist_file]
}

# =============================================================================
# Proof
# =============================================================================
# Every paired signal must follow from the paired registers of up to
# CHT_DEPTH cycles before, which proves the two revisions equal from every
# state in which the paired registers agree, the state after reset included.
#
# SAT does not settle two copies of one multiplier, so the signals of
# CHT_LAST are proved after the others. Once every other pair is proved, the
# later revision reads the earlier one's signals in their place, so that
# opt_merge makes the two multipliers one.

yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make {*}$blacklist_option gold gate equiv
yosys hierarchy -top equiv

if {[llength $last] == 0} {
  yosys equiv_simple -seq $depth {*}$unknown_cells
  yosys equiv_induct -seq $depth {*}$unknown_cells
  yosys equiv_status -assert
} else {
  set last_cells [list]
  foreach signal $last {
    lappend last_cells "w:$signal" %ci1:+\$equiv
  }
  yosys select -set last {*}$last_cells
  yosys select -set others t:\$equiv @last %d

  yosys equiv_simple -seq $depth {*}$unknown_cells @others
  yosys equiv_induct -seq $depth {*}$unknown_cells * t:\$equiv %d @others %u
  yosys equiv_status -assert @others
  yosys equiv_remove -gold @others
  yosys opt_merge
  yosys equiv_simple -seq $depth {*}$unknown_cells
  yosys equiv_status -assert
}
