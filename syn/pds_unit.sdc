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
# rst_ni arrives as at the top, with the top's input delays and 10 percent of the period for
# the reset tree added to the late figure.
set reset_max [expr {0.20 * $clock_period + 0.10 * $clock_period}]
set reset_min [expr {0.02 * $clock_period}]
set_input_delay -clock clk_i -max $reset_max [get_ports rst_ni]
set_input_delay -clock clk_i -min $reset_min [get_ports rst_ni]
