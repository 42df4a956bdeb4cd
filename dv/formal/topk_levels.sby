[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top shr_topk_levels_formal shr_pkg.sv shr_fp_pkg.sv shr_topk_pkg.sv shr_topk_level.sv shr_topk_levels_formal.sv
prep -top shr_topk_levels_formal

[files]
rtl/common/shr_pkg.sv
rtl/common/shr_fp_pkg.sv
rtl/topk/shr_topk_pkg.sv
rtl/topk/shr_topk_level.sv
dv/formal/shr_topk_levels_formal.sv
