rtl/frontend/shr_frontend.sv
