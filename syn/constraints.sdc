# Scrubwren FTM timing constraints

# Times are in picoseconds, as in the ASAP7 libraries.

# Core clock, 425 MHz
set clock_period 2350
create_clock -name clk -period $clock_period [get_ports clk]

# Keep 50 ps of setup margin for skew and jitter, which layout has not built
# yet, and 10 ps of hold margin, because jitter does not move a launch and a
# capture on the same edge
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Port groups
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports rst_n]]

# Input and output delays
#
# The PHY, MAC and host interconnect launch from and capture into flops on
# the same clock. The maximum delay of 700 ps (30% of the period) is their
# clock-to-output or setup time plus top-level wire, which leaves 1650 ps for
# the logic behind each port. The minimum delay of 40 ps is a neighbour's
# fastest clock-to-output on a short wire. The output minimum of -40 ps asks
# for 40 ps of hold margin at the neighbour's flops.
set_input_delay -max 700 -clock clk $data_inputs
set_input_delay -min 40 -clock clk $data_inputs
set_output_delay -max 700 -clock clk [all_outputs]
set_output_delay -min -40 -clock clk [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset before layout
#
# rst_n is a synchronous reset that reaches every control flop through one
# unbuffered net until layout builds its buffer tree, so its timing before
# placement says nothing. It is excluded from synthesis timing only. Layout
# reads this file without SWR_PRE_LAYOUT and times rst_n like a data input.
set_input_delay -max 700 -clock clk [get_ports rst_n]
set_input_delay -min 40 -clock clk [get_ports rst_n]
if {[info exists ::env(SWR_PRE_LAYOUT)]} {
  set_false_path -from [get_ports rst_n]
}
