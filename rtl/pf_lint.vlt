`verilator_config

// The assertion macros disable on the reset inside a clocked property, and the
// linter counts that as a synchronous use of the asynchronous reset. Only nets
// named as resets (rst_*) are waived.
lint_off -rule SYNCASYNCNET -file "*" -match "*: '*rst*'"

// The packages declare constants for every unit, the register header and the
// testbenches, so a build may leave some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/pf_*pkg.sv"

// The top's parameters repeat the package's build values so that an
// integrator sees them. They hide the package names on purpose and are
// checked equal to them at elaboration.
lint_off -rule VARHIDDEN -file "*/pf_engine.sv" -match "*: 'P'"
lint_off -rule VARHIDDEN -file "*/pf_engine.sv" -match "*: 'CONTEXTS'"
lint_off -rule VARHIDDEN -file "*/pf_engine.sv" -match "*: 'TAPS'"
lint_off -rule VARHIDDEN -file "*/pf_engine.sv" -match "*: 'PHASES'"

// Ingress TREADY is the synchronized reset itself, so the reset net also
// reaches the accept logic through that port.
lint_off -rule SYNCASYNCNET -file "*" -match "*: 's_axis_tready_o'"
