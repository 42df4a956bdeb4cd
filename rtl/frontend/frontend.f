rtl/frontend/shr_frontend_pkg.sv
rtl/frontend/shr_frontend_check.sv
rtl/frontend/shr_frontend.sv
