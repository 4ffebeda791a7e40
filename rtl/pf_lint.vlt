`verilator_config

// The assertion macros disable on the reset inside a clocked property, and the
// linter counts that as a synchronous use of the asynchronous reset. Only nets
// named as resets (rst_*) are waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*rst*'"

// The packages declare constants for every unit, the register header and the
// testbenches, so a build may leave some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pf_*pkg.sv"
