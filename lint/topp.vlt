`verilator_config
// The sampler's package names every constant of its interface specification,
// including some that only the testbench or software uses.
lint_off -rule UNUSEDPARAM -file "*shr_topp_pkg.sv"
// The sampler reads the whole common file list, and uses none of the
// floating-point tables that only the engine's datapath needs.
lint_off -rule UNUSEDPARAM -file "*shr_fp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*shr_exp2_table_pkg.sv"
// Every unit gets the whole dispatched job and keeps only the fields it uses.
// The reader issues reads and leaves c, p and u to the datapath.
lint_off -rule UNUSEDSIGNAL -file "*shr_topp_reader_sweep.sv" -match "*'fe_reader_job'*"
// The buffer needs only the tag, to clear that tag's holds, cuts and skips.
lint_off -rule UNUSEDSIGNAL -file "*shr_topp_buffer.sv" -match "*'fe_units_job'*"
// The lanes need only the tag, the greedy flag and c.
lint_off -rule UNUSEDSIGNAL -file "*shr_topp_lanes.sv" -match "*'fe_units_job'*"
// The selector needs only the tag, the greedy flag, p and u.
lint_off -rule UNUSEDSIGNAL -file "*shr_topp_select.sv" -match "*'fe_units_job'*"
// The selector takes only pass-4 beats, and neither their first flag nor the
// end-marker fields, which reach it on the histogram's end port.
lint_off -rule UNUSEDSIGNAL -file "*shr_topp_select.sv" -match "*'lanes_select_beat'*"
// T and r are the product shifted right, so its low bits are never read.
lint_off -rule UNUSEDSIGNAL -file "*shr_topp_select.sv" -match "*'mul_out_product'*"
