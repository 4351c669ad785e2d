# Times in ps, the unit of the first ASAP7 library that synthesis reads.
set clock_period 3000.0

# The units meet each other through wide registered buses, so a port gets 20 percent of the
# period as its maximum delay rather than half. Hold is left to layout, so the minimum is 0.
set port_max [expr {0.20 * $clock_period}]
set port_min 0.0

# CLOCK
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# INPUTS
set_input_delay -clock clk_i -max $port_max [all_inputs -no_clocks]
set_input_delay -clock clk_i -min $port_min [all_inputs -no_clocks]

# OUTPUTS
set_output_delay -clock clk_i -max $port_max [all_outputs]
set_output_delay -clock clk_i -min $port_min [all_outputs]

# TRACE PORTS
# The trace ports feed the testbench monitor alone. They are not ports of pds_top, where
# nothing loads them and synthesis removes their logic, so they are left out here too.
set trace_ports [get_ports -quiet {trace.*}]
if {[llength $trace_ports] > 0} {
  set_false_path -to $trace_ports
}

# RESET
# The reset net is not buffered before placement, so its fan-out would be timed as one
# unbuffered wire. Only data pins are timed here, and a layout run must time the reset paths
# again once the reset tree is built.
set_false_path -from [get_ports rst_ni]
