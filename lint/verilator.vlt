`verilator_config

// packages hold constants for several modules and both builds, and a module or build that
// does not read one of them would otherwise report it as unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
