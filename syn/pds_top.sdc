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
# The reset net is not buffered before placement, so its fan-out would be timed as one
# unbuffered wire. Only data pins are timed here, and a layout run must time the reset paths
# again once the reset tree is built.
set_false_path -from [get_ports rst_ni]
