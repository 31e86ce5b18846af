# Setup timing before placement, shared by the unit and the block runs
# Resets stay unbuffered until placement, so their recovery and removal
# checks would only measure the missing buffer tree. Data pins are timed.
set sta_recovery_removal_checks_enabled 0

set path_count [expr {[info exists ::env(TIMING_PATHS)] ? $::env(TIMING_PATHS) : 10}]

# Slack
set worst [find_timing_paths -path_delay max -scenes WC -group_path_count 1]
puts [format "worst setup slack at WC: %.1f ps" [get_property [lindex $worst 0] slack]]
report_tns -max -digits 1
puts "failing endpoints: [sta::endpoint_violation_count max]"

# Register and macro endpoints
set macro_clocks [get_pins -quiet -of_objects $macros -filter "direction == input && name == clk"]
set macro_inputs [get_pins -quiet -of_objects $macros -filter "direction == input && name != clk"]
set from_pins [concat [all_registers -clock_pins] $macro_clocks]
set to_pins   [concat [all_registers -data_pins] $macro_inputs]

# Register name without bit index, flop type or pin, and macro banks folded
proc signal_name {pin} {
  set name [get_full_name $pin]
  regsub {/[^/]*$} $name {} name
  regsub {\$_.*$} $name {} name
  regsub {[./]g_macro[./].*$} $name { (RAM)} name
  regsub {(\[[0-9]+\])+$} $name {} name
  return $name
}

puts "\nWorst $path_count register-to-register paths, one per pair of signals"
puts [format "%9s %6s  %-60s %s" slack levels startpoint endpoint]
set seen {}
foreach path_end [find_timing_paths -path_delay max -scenes WC -from $from_pins -to $to_pins \
                    -group_path_count 20000 -endpoint_path_count 1 -sort_by_slack] {
  set points [get_property $path_end points]
  set start  [signal_name [get_property [lindex $points 0] pin]]
  set end    [signal_name [get_property [lindex $points end] pin]]
  if {[dict exists $seen "$start $end"]} {
    continue
  }
  dict set seen "$start $end" [list [get_property [lindex $points 0] pin] \
                                  [get_property [lindex $points end] pin]]
  puts [format "%9.1f %6d  %-60s %s" [get_property $path_end slack] \
          [expr {[llength $points] / 2}] $start $end]
  if {[dict size $seen] >= $path_count} {
    break
  }
}

puts "\nWorst three of them in full"
foreach pins [lrange [dict values $seen] 0 2] {
  report_checks -path_delay max -scenes WC -from [lindex $pins 0] -to [lindex $pins 1] \
    -fields {fanout} -digits 1
}

# Endpoints and ports nothing constrains
source [file join [file dirname [info script]] constraint_check.tcl]
puts ""
if {[constraints_complete]} {
  puts "constraint check: passed"
} else {
  puts "constraint check: FAILED"
}
