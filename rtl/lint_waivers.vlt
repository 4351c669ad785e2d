`verilator_config

// The package holds the constants of every unit, and a build of one block reads only some of them.
lint_off -rule UNUSEDPARAM -file "*/pds_pkg.sv"

// The run-control abort is a hardware signal name, never a C++ symbol of the model.
lint_off -rule SYMRSVDWORD -file "*/pds_runctl_if.sv" -match "*abort*"

// The trace interface and the write-port tags are read only by the testbench monitors.
lint_off -rule UNUSEDSIGNAL -file "*/pds_trace_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/pds_vrf_wr_if.sv" -match "*'tag'*"
lint_off -rule UNUSEDSIGNAL -file "*/pds_preg_wr_if.sv" -match "*'tag'*"

// Control takes the halted edge for its interrupt and the scalar slot takes the DMA result
// on its fixed cycle, so these two strobes are kept for the checkers.
lint_off -rule UNUSEDSIGNAL -file "*/pds_runctl_if.sv" -match "*'bp_hit'*"
lint_off -rule UNUSEDSIGNAL -file "*/pds_dmactl_if.sv" -match "*'result_valid'*"
