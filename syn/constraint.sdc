# Processing and ADC clocks of scv_demod
set clk_period     2.378
set clk_adc_period 54.688

create_clock -name clk -period [expr {$clk_period * 1000}] [get_ports clk]
create_clock -name clk_adc -period [expr {$clk_adc_period * 1000}] [get_ports clk_adc]

# The two domains meet only in the Gray-pointer FIFO and the reset synchronizers
set_clock_groups -asynchronous -group {clk} -group {clk_adc}

# Port budgets in picoseconds, maximum and minimum
set clk_inputs  [lsearch -inline -all -not -exact [all_inputs] [get_ports {clk clk_adc rst_n rst_adc_n adc_i* adc_q*}]]
set_input_delay  -max 600 -clock clk $clk_inputs
set_input_delay  -min 50  -clock clk $clk_inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min 50  -clock clk [all_outputs]
set_input_delay  -max 15000 -clock clk_adc [get_ports {adc_i* adc_q*}]
set_input_delay  -min 500   -clock clk_adc [get_ports {adc_i* adc_q*}]

# Resets are asynchronous in assertion and released through synchronizers
set_false_path -from [get_ports {rst_n rst_adc_n}]
