# Times in ps, the unit of the first ASAP7 library that synthesis reads.
set clock_period 3000.0

# Both AXI ports face an interconnect that registers its side, so 20 percent of
# the period is left to the outside for the late figure. The early figures are
# for hold in layout: an input changes no sooner than 2 percent of the period
# after the edge, and an output may be captured with no delay outside.
set input_max  [expr {0.20 * $clock_period}]
set input_min  [expr {0.02 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min 0.0

# CLOCK
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# INPUTS
set_input_delay -clock clk_i -max $input_max [all_inputs -no_clocks]
set_input_delay -clock clk_i -min $input_min [all_inputs -no_clocks]

# OUTPUTS
set_output_delay -clock clk_i -max $output_max [all_outputs]
set_output_delay -clock clk_i -min $output_min [all_outputs]

# RESET
# rst_ni is a synchronous input and is timed like the others, with 10 percent of the period
# added to its late figure for the part of the reset tree that runs from the port to the units.
# Each unit's layout builds and times its own part. The early figure takes no allowance,
# because the nearest loads may sit close to the port.
set reset_tree [expr {0.10 * $clock_period}]
set_input_delay -clock clk_i -max [expr {$input_max + $reset_tree}] [get_ports rst_ni]
set_input_delay -clock clk_i -min $input_min [get_ports rst_ni]
