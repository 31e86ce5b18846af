# Timing models of a block before placement, one per corner
source [file join [file dirname [info script]] block_read.tcl]

# Recovery and removal are left out of the models, as in every timing run
# before placement, because the reset nets are not buffered yet. A reset pin
# that only reaches flop resets then has no arc at all.
set sta_recovery_removal_checks_enabled 0

foreach corner {WC BC} {
  write_timing_model -scene $corner -library_name $::env(TOP)_$corner -cell_name $::env(TOP) \
    $::env(MODEL)_$corner.lib
}
