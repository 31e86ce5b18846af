# Area and setup timing of a unit built around block models, before placement
source [file join [file dirname [info script]] block_read.tcl]

# Size
# Block models count as macros, so their pins are register endpoints below
set leaves {}
foreach cell [get_cells -hierarchical *] {
  if {[llength [get_lib_cells -quiet -of_objects $cell]]} {
    lappend leaves $cell
  }
}
set macros {}
set blocks 0
set area 0.0
foreach cell $leaves {
  set master [get_property $cell ref_name]
  if {[string match fake* $master] || $master in $::env(BLOCKS)} {
    lappend macros $cell
  }
  if {$master in $::env(BLOCKS)} {
    incr blocks
  } else {
    set area [expr {$area + [get_property [get_lib_cells -of_objects $cell] area]}]
  }
}
puts "cells:      [expr {[llength $leaves] - [llength $macros]}]"
puts "macros:     [expr {[llength $macros] - $blocks}]"
puts "blocks:     $blocks"
puts [format "area:       %.0f um2 without the blocks" $area]

source [file join [file dirname [info script]] synth_report.tcl]
