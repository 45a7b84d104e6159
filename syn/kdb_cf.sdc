# Kigoma-DBF color-flow processor constraints, times in ps

# Core clock, 400 MHz
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Jitter moves both edges of a hold check alike, so hold keeps only a skew margin
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Port budgets, separate early and late limits
# The streams and the APB come from other blocks on the same clock, so every
# port gets a quarter of the period as its late budget.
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

# Asynchronous reset
# The reset input is asserted asynchronously and released through the
# synchronizer, so no path from the port is timed.
set_false_path -from [get_ports rst_n]

# Before placement the synchronized reset net is one unbuffered net to every
# register, so synthesis times data pins only. The layout flow sets
# KDB_TIME_RESET and times recovery and removal once the net is buffered.
if {![info exists ::env(KDB_TIME_RESET)]} {
  set_false_path -through [get_nets -hierarchical *rst_sync_n]
}
