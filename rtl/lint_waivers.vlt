`verilator_config

// The package holds the constants of every unit, and a build of one block reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/pds_pkg.sv"

// The run-control abort is a hardware signal name, never a C++ symbol of the model.
lint_off -rule SYMRSVDWORD -file "*/pds_runctl_if.sv" -match "*abort*"
