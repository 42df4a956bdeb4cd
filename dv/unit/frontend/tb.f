rtl/common/shr_pkg.sv
-f rtl/frontend/frontend.f
dv/checkers/shr_frontend_checker.sv
dv/unit/frontend/tb_frontend.sv
