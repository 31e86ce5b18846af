# Ports and endpoints that no constraint reaches
#
# check_setup misses an input whose delay names no clock, because read_sdc
# drops the clock and keeps the delay, so we also look for an unconstrained
# path from every input bus and to every output bus. Recovery and removal
# checks are on meanwhile, or every path to a reset pin would count.
proc constraints_complete {} {
  global sta_recovery_removal_checks_enabled
  set recovery_removal $sta_recovery_removal_checks_enabled
  set sta_recovery_removal_checks_enabled 1

  set complete [check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay]

  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }

  foreach {direction ports} [list -from [all_inputs] -to [all_outputs]] {
    set buses [dict create]
    foreach port $ports {
      set name [get_full_name $port]
      if {$name ni $clock_ports} {
        regsub {\[[0-9]+\]$} $name {} bus
        dict lappend buses $bus $port
      }
    }
    dict for {bus bits} $buses {
      foreach path_end [find_timing_paths $direction $bits -unconstrained -path_delay min_max \
                          -group_path_count 1 -endpoint_path_count 1] {
        if {[get_property $path_end slack] eq "INF"} {
          puts "unconstrained path [string range $direction 1 end] port $bus"
          set complete 0
          break
        }
      }
    }
  }

  set sta_recovery_removal_checks_enabled $recovery_removal
  return $complete
}
