`verilator_config

// Only the RTL is measured: the testbench, model and checkers carry no
// line or branch points, which also keeps the coverage build small.
coverage_off -file "dv/*"
