# Clocks and port budgets for scv_demod and for each unit on its own
#
# ASAP7 libraries are in picoseconds. The flow also reads clk_period from this
# line to set the ABC target, so it must stay a plain number in ps.
set clk_period     2378
set clk_adc_period 54688

set design [current_design]

# Clocks
create_clock -name clk -period $clk_period [get_ports clk]

set has_adc [llength [get_ports -quiet clk_adc]]
if {$has_adc} {
  create_clock -name clk_adc -period $clk_adc_period [get_ports clk_adc]

  # The domains meet only in the Gray-pointer FIFO and the reset
  # synchronizers, so no path between them is timed.
  set_clock_groups -asynchronous -group {clk} -group {clk_adc}
}

# Port groups
set adc_ports   {}
set proc_inputs {}
set raw_resets  {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name in {clk clk_adc}} {
    continue
  }
  if {$name eq "rst_adc_n" || [string match adc_* $name]} {
    lappend adc_ports $port
  } else {
    lappend proc_inputs $port
  }
  if {$name eq "rst_adc_n" || ($name eq "rst_n" && $design in {scv_demod scv_front})} {
    lappend raw_resets $port
  }
}

# Processing-domain ports
# Inside the block every port of a unit meets a register of its neighbour, so
# the budget is a quarter of the period each side. The minimum delays stand
# for the shortest clock-to-output path outside and a zero external hold time.
set_input_delay  -max 600 -clock clk $proc_inputs
set_input_delay  -min 50  -clock clk $proc_inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min 0   -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $proc_inputs
set_load 4.0 [all_outputs]

# ADC words and reset
if {[llength $adc_ports]} {
  set_input_delay -max 15000 -clock clk_adc $adc_ports
  set_input_delay -min 500   -clock clk_adc $adc_ports
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $adc_ports
}

# Raw resets
# At the top and in scv_front the reset ports are raw. They assert
# asynchronously and every release passes through a scv_rst_sync, so no path
# from them is timed, whatever delay they carry above. A unit further down
# gets rst_n already synchronized, and there it is timed like any input.
if {[llength $raw_resets]} {
  set_false_path -from $raw_resets
}
