rtl/topp/shr_topp_frontend.sv
