# Times in ps, the unit of the ASAP7 cell libraries.
set clock_period 3000.0

# CLOCK
create_clock -name clk_i -period $clock_period [get_ports clk_i]

# PORTS
# Every port of the unit has a maximum and a minimum delay, taken from the timing of the whole
# design at the unit's border (make pnr-ports), so that units that meet alone also meet when
# joined. rst_ni is synchronous and gets its delays from the table too, with the top's input
# delay and the allowance for the reset tree between the units, and the flow builds the unit's
# own part of that tree.
# The flow reads a copy of this file, so the table is found by the original's path. The design
# is the unit's shell, whose ports carry the unit's own port names.
regsub {_shell$} $::env(DESIGN_NAME) {} unit
source [file join [file dirname $::env(SDC_FILE)] ports $unit.sdc]
