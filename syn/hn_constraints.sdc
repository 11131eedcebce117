set clk_name core_clock
set clk_port_name clk_i
set clk_period 1876

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# PORT DELAYS
# The mesh, memory and APB peers launch and capture on the same clock. Each
# side of a port takes at most 20 % of the period, and at least 5 % for the
# hold checks.
set io_max [expr {round($clk_period * 0.20)}]
set io_min [expr {round($clk_period * 0.05)}]
set non_clock_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock $clk_name $non_clock_inputs
set_input_delay -min $io_min -clock $clk_name $non_clock_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

# RESET
# rst_ni asserts asynchronously and only reaches the two-flop synchronizer,
# whose release is timed from its own flops, so the port itself is not timed.
# A unit laid out on its own gets the synchronized reset at this port, and its
# release is timed like any other input.
if {$::env(DESIGN_NAME) eq "amu_hn_top"} {
  set_false_path -from [get_ports rst_ni]
}
