# Routing completeness of a finished layout

read_db $::env(SWR_ODB)
set block [ord::get_db_block]

# Count signal nets with two or more pins and no routed wire
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Print one line, read by the layout report
puts "route signal_nets $nets unrouted $unrouted routed_check [design_is_routed]"
