# Core clock at 320 MHz. Times are in picoseconds, the unit of the ASAP7 libraries.
set clock_period 3125
set clock_port clk_i

# Port budgets outside the core
set input_max [expr {0.20 * $clock_period}]
set input_min 50
set output_max [expr {0.20 * $clock_period}]
set output_min 0

create_clock -name core_clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty 50 [get_clocks core_clk]

# The reset input is timed as a data input, because its net is unbuffered until placement.
set_input_delay -max $input_max -clock core_clk [all_inputs -no_clocks]
set_input_delay -min $input_min -clock core_clk [all_inputs -no_clocks]
set_output_delay -max $output_max -clock core_clk [all_outputs]
set_output_delay -min $output_min -clock core_clk [all_outputs]
