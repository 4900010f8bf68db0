`verilator_config

// packages hold constants for several modules and both builds, and a module or build that
// does not read one of them would otherwise report it as unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// the acquisition engine is not built, so the acquisition ring input is tied off at the top
// and nothing reads its ready
lint_off -rule PINCONNECTEMPTY -file "*/csh_gnss.sv" -match "*acq_ready_o*"

// in the small build the register request of band C is never driven by a decode and only its
// valid bit is read, by an assertion
lint_off -rule UNUSEDSIGNAL -file "*/csh_gnss.sv" -match "*reg_req*"
