# Worst setup and hold slack of a routed netlist at one corner

foreach lib $::env(SWR_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SWR_NETLIST)
link_design $::env(SWR_TOP)
read_sdc $::env(SWR_SDC)
read_spef $::env(SWR_SPEF)
set_propagated_clock [all_clocks]

# Print one line per check, read by the layout report
puts "corner $::env(SWR_CORNER) setup [format %.1f [sta::worst_slack -max]]"
puts "corner $::env(SWR_CORNER) hold [format %.1f [sta::worst_slack -min]]"
puts "corner $::env(SWR_CORNER) setup_tns [format %.1f [sta::total_negative_slack -max]]"
puts "corner $::env(SWR_CORNER) hold_tns [format %.1f [sta::total_negative_slack -min]]"
