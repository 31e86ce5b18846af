# Parameters of the black-box instances are dropped, because the Verilog
# reader of OpenSTA and OpenROAD does not take them on a macro instance. The
# block is synthesized with its defaults, so an instance that overrides one
# would not match its layout. The refill lanes override none.
foreach module $::env(SYNTH_BLACKBOXES) {
  set cells [tee -q -s result.string dump t:$module]
  set names {}
  foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+)} $cells] {
    lappend names $name
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$module
  }
}
