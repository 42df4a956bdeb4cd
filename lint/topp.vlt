`verilator_config
// The sampler's package names every constant of its interface specification,
// including some that only the testbench or software uses.
lint_off -rule UNUSEDPARAM -file "*shr_topp_pkg.sv"
// The sampler reads the whole common file list, and uses none of the
// floating-point tables that only the engine's datapath needs.
lint_off -rule UNUSEDPARAM -file "*shr_fp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*shr_exp2_table_pkg.sv"
