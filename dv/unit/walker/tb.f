-f rtl/common/common.f
-f rtl/walker/walker.f
rtl/mul_array/shr_mul_pkg.sv
dv/checkers/shr_walker_checker.sv
dv/unit/walker/tb_walker.sv
