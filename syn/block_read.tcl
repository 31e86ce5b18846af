# Libraries, netlist and constraints of one block for OpenSTA outside the flow
define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(${corner}_LIBS) {
    read_liberty -corner $corner $library
  }
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC)
