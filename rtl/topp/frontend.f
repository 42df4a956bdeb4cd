rtl/topp/shr_topp_frontend_pkg.sv
rtl/topp/shr_topp_frontend_check.sv
rtl/topp/shr_topp_frontend_write.sv
rtl/topp/shr_topp_frontend_errors.sv
rtl/topp/shr_topp_frontend.sv
