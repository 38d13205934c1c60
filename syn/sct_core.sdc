# Core clock at 320 MHz. Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3125
set clock_port clk_i

# Port budgets outside the core
set input_max [expr {0.20 * $clock_period}]
set input_min 50
set output_max [expr {0.20 * $clock_period}]
set output_min 0

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks core_clk]
# Hold launches and captures on the same clock edge, so period jitter does not count against it,
# and after clock tree synthesis the skew is that of the built tree. Hold gets the smaller margin.
set_clock_uncertainty -hold 20 [get_clocks core_clk]

# The port delays count from the clock edge at the registers that launch the inputs and capture
# the outputs, which sit on the same clock tree as ours. With an ideal clock that edge is the
# clock's own. After clock tree synthesis, layout takes each delay from the clock arrival at the
# earliest or latest of the unit's own registers, whichever is the harder for the check, at
# every corner (layout/ports.tcl). Timed against an ideal edge instead, every input would seem to
# change a whole tree latency before its capturing register sees the clock.
# The reset input is timed as a data input, because its net is unbuffered until placement.
set_input_delay -max $input_max -clock core_clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock core_clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
