# Area and setup timing of the synthesized netlist at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Size
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ fake*" *]
# The database holds leaf instances only, with or without a kept hierarchy
puts "cells:      [llength [get_cells -hierarchical *]]"
puts "macros:     [llength $macros]"
report_design_area

source [file join [file dirname [info script]] synth_report.tcl]
