`verilator_config
// The shared package names every constant of the interface specification,
// including some that only the testbench or software uses.
lint_off -rule UNUSEDPARAM -file "*shr_pkg.sv"
