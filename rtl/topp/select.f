rtl/topp/shr_topp_select_mul.sv
rtl/topp/shr_topp_select_prefix.sv
rtl/topp/shr_topp_select.sv
