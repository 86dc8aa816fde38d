# Design-rule repair after global routing

# The hold repair of global routing can put a small buffer in front of a wide
# net (the power RAM's address bits, which reach twelve macros), and no later
# stage repairs the slew that this leaves. Repair slew and capacitance once
# more, and only when a violation is found, so that a clean layout is left
# as it is.
estimate_parasitics -global_routing
set slew_faults [sta::max_slew_violation_count]
set cap_faults [sta::max_capacitance_violation_count]
puts "design rules after the hold repair: $slew_faults slew and $cap_faults capacitance violations"

if {$slew_faults + $cap_faults > 0} {
  repair_design -verbose

  # Legalize the new buffers and route the nets they changed
  global_route -start_incremental
  detailed_placement
  global_route -end_incremental

  estimate_parasitics -global_routing
  puts "design rules after their repair: [sta::max_slew_violation_count] slew and\
    [sta::max_capacitance_violation_count] capacitance violations"
}
