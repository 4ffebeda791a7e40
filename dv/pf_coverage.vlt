`verilator_config

// Coverage counts the RTL only. Counters in the testbench would only make its
// large test program slower to compile.
coverage_off -file "dv/*"
