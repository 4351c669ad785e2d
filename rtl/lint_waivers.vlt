`verilator_config

// The package holds the constants of every unit, and a build of one block reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/pds_pkg.sv"
