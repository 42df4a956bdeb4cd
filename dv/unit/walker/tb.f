-f rtl/common/common.f
-f rtl/walker/walker.f
dv/checkers/shr_walker_checker.sv
dv/unit/walker/tb_walker.sv
