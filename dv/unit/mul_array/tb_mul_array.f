-f rtl/common/common.f
-f rtl/mul_array/mul_array.f
dv/checkers/shr_mul_array_checker.sv
dv/checkers/shr_queue_checker.sv
dv/unit/mul_array/tb_mul_array.sv
