# Kigoma-DBF transmit sequencer constraints, times in ps

# Core clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Jitter moves both edges of a hold check alike, so hold keeps only a skew margin
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Port budgets, separate early and late limits
# The links between instances (sync, ready and halt) pass through board or
# package wiring and the OR and AND of the other instances, so they get the
# same quarter-period budget as every other port.
set input_max [expr {0.25 * $clock_period}]
set input_min 50
set output_max [expr {0.25 * $clock_period}]
set output_min 50

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Asynchronous inputs
# The reset input is asserted asynchronously and released through the
# synchronizer, so no path from the port is timed. The fault input clears the
# pulser flops with no clock edge, which is its purpose, and reaches the
# logic only through its own two-flop synchronizer, so it is not timed either.
set_false_path -from [get_ports rst_n]
set_false_path -from [get_ports hv_fault]

# Before placement the synchronized reset and the fault clamp's clear are
# unbuffered nets to every register they reach, so synthesis times data pins
# only. The layout flow sets KDB_TIME_RESET and times recovery and removal of
# both once their nets are buffered.
if {![info exists ::env(KDB_TIME_RESET)]} {
  set_false_path -through [get_nets -hierarchical *rst_sync_n]
  set_false_path -through [get_nets -hierarchical *clear_n]
}
