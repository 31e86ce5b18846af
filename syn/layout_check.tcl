# Routing, DRC and slack of a finished layout at both corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

set failures {}

# Routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets: $unrouted"
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# Router DRC
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count 0
if {![file exists $drc_file]} {
  lappend failures "no router DRC report"
} else {
  set handle [open $drc_file]
  foreach line [split [read $handle] "\n"] {
    if {[string match "*violation type*" $line]} {
      incr drc_count
    }
  }
  close $handle
}
puts "router DRC violations: $drc_count"
if {$drc_count > 0} {
  lappend failures "$drc_count router DRC violations"
}

# Endpoints and ports nothing constrains
source [file join [file dirname [info script]] constraint_check.tcl]
if {![constraints_complete]} {
  lappend failures "unconstrained endpoints or ports"
}

# Slack
proc worst_slack {corner delay} {
  set slack ""
  foreach path_end [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 1] {
    set path_slack [get_property $path_end slack]
    if {$slack eq "" || $path_slack < $slack} {
      set slack $path_slack
    }
  }
  return $slack
}

foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slack [worst_slack $corner $delay]
    if {$slack eq ""} {
      puts "corner $corner: no $check path is timed"
      lappend failures "no $check path at $corner"
    } else {
      puts [format "corner %s: %s slack %.1f ps" $corner $check $slack]
      if {$slack < 0} {
        lappend failures "$check slack $slack at $corner"
      }
    }
  }
}

if {[llength $failures]} {
  puts "layout check FAILED: [join $failures {, }]"
  exit 1
}
puts "layout check passed"
