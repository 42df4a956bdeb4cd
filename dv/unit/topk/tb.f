-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/topk/topk.f
dv/checkers/shr_topk_checker.sv
dv/unit/topk/tb_topk.sv
