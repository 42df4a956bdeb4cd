rtl/mul_array/shr_mul_array.sv
