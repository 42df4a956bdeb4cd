rtl/topp/shr_topp_select.sv
