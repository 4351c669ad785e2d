lassign $argv top file_list sdc_file out_dir liberty_files dont_use threads units

if {$threads ne ""} {
  set_thread_count $threads
}

# LIBRARIES
# The first library sets the time unit, so the macros' libraries (in ns) come last.
foreach liberty $liberty_files {
  read_liberty $liberty
}
set_dont_use $dont_use

# MEMORIES
# The CSR walk engine keeps its line slots (10,240 bits) in registers, over the default limit of
# 4,096 bits. Larger arrays still stop the run, because those belong in the RAM macros.
set_memory_limit 16384

# SOURCES
set sources {}
set list_file [open $file_list]
foreach line [split [read $list_file] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_file

# Each unit is built where it stands, with the times of the whole design, and keeps the ports
# of its text, so that the layout constraints can be taken from the times at its border.
set_keep_hierarchy -in_place $units
read_rtl -top $top -ignore_assertions $sources
set_design_rules -same_polarity
read_sdc $sdc_file

# BUILD
synthesize

# REPORTS
report_results > $out_dir/results.txt
report_checks -path_count 400000 -format end > $out_dir/endpoints_all.txt
report_cell_usage > $out_dir/cells.txt
write_netlist $out_dir/$top.v
