# =============================================================================
# tx_select_deficit.tcl : shaper deficit update against the revision before
# =============================================================================

set gold_dir $::env(CHT_GOLD)
set gate_dir $::env(CHT_GATE)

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
  return $files
}

proc load {dir name} {
  yosys read_slang -D SYNTHESIS --ignore-assertions --compat=vcs \
    --top cht_tx_select_shaper {*}[source_files $dir]
  yosys hierarchy -check -top cht_tx_select_shaper
  yosys proc
  yosys flatten -noscopeinfo
  yosys opt_clean
  yosys async2sync
  yosys rename cht_tx_select_shaper $name
  yosys design -stash $name
}

load $gold_dir gold
load $gate_dir gate

# =============================================================================
# Proof
# =============================================================================
# Both revisions keep the same registers under the same names, so every
# register and output is paired by name. Each pair must follow from the
# paired registers of the cycle before. The visited class pick is left
# unpaired, because the later revision forms it also in cycles without a
# visit, where the earlier one holds it at zero.

set blacklist [open tx_select_deficit_blacklist.txt w]
puts $blacklist [join {visit_level visit_pick visited} "\n"]
close $blacklist

yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make -blacklist tx_select_deficit_blacklist.txt gold gate equiv
yosys hierarchy -top equiv
yosys equiv_simple -seq 1
yosys equiv_induct -seq 1
yosys equiv_status -assert
