`verilator_config

// packages hold constants for several modules and both builds, and a module or build that
// does not read one of them would otherwise report it as unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// in the small build the register request of band C is never driven by a decode and only its
// valid bit is read, by an assertion
lint_off -rule UNUSEDSIGNAL -file "*/csh_gnss.sv" -match "*reg_req*"
