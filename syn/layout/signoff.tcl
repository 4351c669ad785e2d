# Everything below goes to one report, printed through the timer's redirection so that the
# timing reports and the counts keep their order.
set block [ord::get_db_block]
sta::redirect_file_begin $::env(REPORTS_DIR)/signoff.rpt

# CELLS
set logic_cells 0
set macros 0
set physical_cells 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isFiller] || [$master isEndCap] || [string match "TAPCELL*" [$master getName]]} {
    incr physical_cells
  } else {
    incr logic_cells
  }
}
puts "## cells"
puts "logic $logic_cells"
puts "macros $macros"
puts "physical $physical_cells"

puts "## area"
report_design_area

# ROUTING
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
  }
}
puts "## routed"
puts "nets without wires $open_nets"

# TIMING AT EACH CORNER
foreach corner $::env(CORNERS) {
  foreach {kind check} {max setup min hold} {
    puts "## $check $corner"
    report_checks -path_delay $kind -scenes $corner -group_path_count 1 -format end -digits 1
  }
}

# CONSTRAINTS
puts "## unconstrained"
check_setup -verbose -unconstrained_endpoints -no_input_delay -no_output_delay

puts "## end"
sta::redirect_file_end

# FAILING PATHS
# Every failing endpoint, and the worst path of each check at each corner in full
sta::redirect_file_begin $::env(REPORTS_DIR)/signoff_paths.rpt
foreach corner $::env(CORNERS) {
  foreach kind {max min} {
    puts "## $kind $corner"
    report_checks -path_delay $kind -scenes $corner -group_path_count 1 -fields {fanout cap slew} -digits 1
    report_checks -path_delay $kind -scenes $corner -group_path_count 100000 -endpoint_path_count 1 \
      -slack_max 0 -format end -digits 1
  }
}
sta::redirect_file_end
