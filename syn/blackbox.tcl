# =============================================================================
# blackbox.tcl : parameters off the black-box instances
# =============================================================================

# slang sets every parameter of a black-boxed module on its instances, its
# local parameters included. The hard macro's model has none, and the
# netlist reader of OpenROAD rejects them, so they are removed here.
foreach module $::env(SYNTH_BLACKBOXES) {
  set text [tee -q -s result.string dump t:$module]
  foreach {- name} [regexp -all -inline {parameter \\(\S+)} $text] {
    setparam -unset $name t:$module
  }
}
