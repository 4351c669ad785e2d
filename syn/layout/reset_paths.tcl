# Run by OpenSTA on the netlist of make pnr-ports. For every unit it reports the worst setup
# and hold path from rst_ni at the top through the unit's own rst_ni, and the two slacks in
# one line a unit, which the run fails on when a unit has no timed reset path.

# DESIGN
foreach liberty $::env(PORT_LIBS) {
  read_liberty $liberty
}
read_verilog $::env(PORT_NETLIST)
link_design $::env(PORT_TOP)
read_sdc $::env(PORT_SDC)

# WORST PATHS
set reset [get_ports rst_ni]
set missing 0
foreach unit $::env(PORT_UNITS) {
  set instance u_[string range $unit 4 end]
  set border [get_pins -quiet $instance/rst_ni]
  if {$border eq ""} {
    puts "$unit: no rst_ni pin"
    incr missing
    continue
  }
  set slacks {}
  foreach delay {max min} {
    set paths [find_timing_paths -from $reset -through $border -path_delay $delay -group_path_count 1]
    if {$paths eq ""} {
      lappend slacks none
      continue
    }
    set path [lindex $paths 0]
    lappend slacks [format %.1f [get_property $path slack]]
    puts "== $unit $delay"
    report_checks -from $reset -through $border -path_delay $delay -fields {fanout} -digits 1
  }
  lassign $slacks setup hold
  if {$setup eq "none" || $hold eq "none"} {
    incr missing
  }
  puts "reset $unit: setup $setup hold $hold"
}
if {$missing > 0} {
  puts "reset paths: $missing units without a timed path"
  exit 1
}
