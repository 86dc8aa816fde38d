# Synthesis of one build with its reports
#
# Words: top, output folder, SDC, Liberty files, dont-use patterns, kept
# unit modules, threads, top parameters (name=value), then the source files.

lassign $argv top out sdc libs dont_use units threads params
set sources [lrange $argv 8 end]
file mkdir $out

# Read the libraries, standard cells first so that they set the units
foreach lib $libs {
  read_liberty $lib
}
set_dont_use $dont_use
set_thread_count $threads

# Keep one level of hierarchy per unit
set_keep_hierarchy $units
set_design_rules -same_polarity

# Aim at 94% of the period. gatesyn trades all spare time for area against its
# layout estimate, which left the ideal-clock timing of the netlist (the slack
# that make synth reports) up to 200 ps short; this keeps that margin instead.
set_layout_estimate -figures {aim 0.94}

# Read the design and its constraints
set options {}
foreach param $params {
  lappend options -parameter $param
}

# Leave the named modules as black boxes (SWR_BOXES), for the proof of the glue between units.
# A box is named by its parameter values, because the proof cannot read parameters on an instance.
if {[info exists ::env(SWR_BOXES)]} {
  foreach box $::env(SWR_BOXES) {
    lappend options -blackbox $box
  }
  lappend options -boxes_by_parameters
}
read_rtl -top $top {*}$options {*}$sources
read_sdc $sdc

# Gate the clocks of registers that share an enable, and keep the hints for the proof
set gating [expr {[info exists ::env(SWR_CLOCK_GATING)] && $::env(SWR_CLOCK_GATING) eq "1"}]
if {$gating} {
  set_clock_gating
}

# Synthesize and report
if {$gating} {
  synthesize -stages $out/stages
  write_hints $out/hints
} else {
  synthesize
}
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_checks -path_count 20 -digits 1 > $out/paths.txt
report_checks -path_count 1000000 -slack_max 0 -format end -digits 1 > $out/failing.txt
report_estimate > $out/estimate.txt
write_netlist $out/$top.v
