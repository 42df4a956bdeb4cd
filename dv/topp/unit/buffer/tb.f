-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/topp/shr_topp_pkg.sv
-f rtl/topp/buffer.f
dv/checkers/shr_topp_buffer_checker.sv
-f dv/common/common.f
dv/topp/unit/buffer/tb_topp_buffer_pkg.sv
dv/topp/unit/buffer/tb_topp_buffer.sv
