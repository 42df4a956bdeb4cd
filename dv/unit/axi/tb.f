-f rtl/common/common.f
-f rtl/macros/macros.f
-f rtl/axi/axi.f
dv/checkers/shr_axi_checker.sv
dv/checkers/shr_queue_checker.sv
dv/unit/axi/shr_axi_tb_if.sv
dv/unit/axi/shr_axi_tb_pkg.sv
dv/unit/axi/shr_axi_tb.sv
