`verilator_config
// The quantizer's package names every constant of its interface specification,
// including some that only the testbench or software uses.
lint_off -rule UNUSEDPARAM -file "*shr_kvq_pkg.sv"
// The quantizer reads the whole common file list, and uses none of the
// floating-point latencies or tables that only the engine's datapath needs.
lint_off -rule UNUSEDPARAM -file "*shr_fp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*shr_exp2_table_pkg.sv"
