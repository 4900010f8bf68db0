`verilator_config

// the shared package holds constants for every unit and both builds, and a build that
// does not read one of them would otherwise report it
lint_off -rule UNUSEDPARAM -file "*csh_pkg.sv"
