rtl/mul_array/shr_mul_pkg.sv
rtl/mul_array/shr_mul_skid.sv
rtl/mul_array/shr_mul_queue.sv
rtl/mul_array/shr_mul_head_tree.sv
rtl/mul_array/shr_mul_reduce.sv
rtl/mul_array/shr_mul_array.sv
