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
}

# Port groups
# Only scv_demod and scv_front have ADC ports. Elsewhere a name such as
# adc_in_reset is a processing-domain signal like any other.
proc base_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

set adc_ports   {}
set proc_inputs {}
set raw_resets  {}
foreach port [all_inputs] {
  set name [base_name $port]
  if {$name in {clk clk_adc}} {
    continue
  }
  if {$has_adc && $name in {adc_i adc_q rst_adc_n}} {
    lappend adc_ports $port
  } else {
    lappend proc_inputs $port
  }
  if {$name eq "rst_adc_n" || ($name eq "rst_n" && $design in {scv_demod scv_front})} {
    lappend raw_resets $port
  }
}

# Processing-domain ports
# Outside the chains below, a unit output leaves a flop of the unit and a unit
# input ends at one, so each side gets a quarter of the period for the
# neighbour's flop and the wire between. The minimum delays stand for the
# shortest clock-to-output path outside and a zero external hold time.
set_input_delay  -max 600 -clock clk $proc_inputs
set_input_delay  -min 50  -clock clk $proc_inputs
set_output_delay -max 600 -clock clk [all_outputs]
set_output_delay -min 0   -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $proc_inputs
set_load 4.0 [all_outputs]

# Feedthrough chains
# A few unit outputs are combinational from the unit's own inputs, so a chain
# of three units shares one period: 400 ps from the first unit's flops to its
# port, 200 ps of wire per hop, 800 ps through the middle unit and 778 ps
# into the last unit's flops. The middle unit's input keeps the usual 600 ps,
# which is the first unit's share plus one wire, so only the three roles
# below differ from the quarter budgets. The chains are
#   regs ps_tbl_req  > postsync tbl_req_ready  > regs
#   regs di_tbl_req  > deint tbl_req_ready     > regs
#   regs rx_enable   > resamp out_valid        > presync, fft
#   regs cfg         > ctrl presync_cmd        > presync
#   postsync out_cell > chest in_ready         > postsync out_ready
set feed_start   400
set feed_wire    200
set feed_through 800
set feed_end     [expr {$clk_period - $feed_start - 2 * $feed_wire - $feed_through}]

set chain_starts [dict create \
  scv_regs     {ps_tbl_req di_tbl_req di_tbl_req_valid cfg rx_enable} \
  scv_postsync {out_cell}]
set chain_throughs [dict create \
  scv_chest    {in_ready} \
  scv_postsync {tbl_req_ready} \
  scv_deint    {tbl_req_ready} \
  scv_resamp   {out_valid} \
  scv_ctrl     {presync_cmd}]
set chain_ends [dict create \
  scv_regs     {ps_tbl_req_ready di_tbl_req_ready} \
  scv_postsync {out_ready} \
  scv_presync  {in_valid cmd} \
  scv_fft      {in_valid}]

proc chain_ports {table design direction} {
  set ports {}
  if {[dict exists $table $design]} {
    foreach name [dict get $table $design] {
      set matched [get_ports -quiet $name]
      if {![llength $matched] || [get_property [lindex $matched 0] direction] ne $direction} {
        error "no $direction port $name on $design for its feedthrough budget"
      }
      lappend ports {*}$matched
    }
  }
  return $ports
}

set start_ports   [chain_ports $chain_starts $design output]
set through_ports [chain_ports $chain_throughs $design output]
set end_ports     [chain_ports $chain_ends $design input]

if {[llength $start_ports]} {
  set_output_delay -max [expr {$clk_period - $feed_start}] -clock clk $start_ports
}
if {[llength $through_ports]} {
  set_output_delay -max [expr {$feed_end + $feed_wire}] -clock clk $through_ports
}
if {[llength $end_ports]} {
  set_input_delay -max [expr {$clk_period - $feed_end}] -clock clk $end_ports
}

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

# Clock crossing
# The domains meet in the Gray-pointer FIFO of scv_afifo, in single-bit
# synchronizers and in the reset synchronizers. We bound the FIFO storage to
# one clk period, half of the two that pass at least between the write of a
# word and its capture in sample_word, and the path into each pointer
# synchronizer to half a clk period, so the bits of one pointer never arrive
# a whole read-side cycle apart. Every other path between the domains is false. OpenSTA lets
# set_clock_groups override the bounds, so the false paths list their
# registers instead, and it spells -datapath_only as -ignore_clock_latency.
# The pointer flops are found by the synchronizers they feed, because
# synthesis shares the top Gray bit with the binary counter.
if {$has_adc} {
  proc crossing_registers {clock pattern} {
    set cells {}
    foreach cell [all_registers -cells -clock $clock] {
      if {[regexp $pattern [get_full_name $cell]]} {
        lappend cells $cell
      }
    }
    if {![llength $cells]} {
      error "no $clock register matches $pattern"
    }
    return $cells
  }

  proc all_but {cells excluded} {
    set kept {}
    foreach cell $cells {
      if {$cell ni $excluded} {
        lappend kept $cell
      }
    }
    return $kept
  }

  set fifo_storage    [crossing_registers clk_adc {u_afifo[./\\]+mem\M}]
  set write_gray_sync [crossing_registers clk {u_afifo[./\\]+g_sync_write_gray\M}]
  set read_gray_sync  [crossing_registers clk_adc {u_afifo[./\\]+g_sync_read_gray\M}]
  set fifo_read_side  [crossing_registers clk {u_afifo[./\\]}]

  set_max_delay -ignore_clock_latency $clk_period -from $fifo_storage -to [get_clocks clk]
  set_max_delay -ignore_clock_latency [expr {$clk_period / 2}] -from [get_clocks clk_adc] \
    -to $write_gray_sync
  set_max_delay -ignore_clock_latency [expr {$clk_period / 2}] -from [get_clocks clk] \
    -to $read_gray_sync
  set_false_path -hold -from $fifo_storage -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk_adc] -to $write_gray_sync
  set_false_path -hold -from [get_clocks clk] -to $read_gray_sync

  set_false_path -from [all_but [all_registers -cells -clock clk_adc] $fifo_storage] \
    -to [all_but $fifo_read_side $write_gray_sync]
  set_false_path -from [get_clocks clk] \
    -to [all_but [all_registers -cells -clock clk_adc] $read_gray_sync]
}
