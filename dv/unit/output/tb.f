-f rtl/common/common.f
-f rtl/output/output.f
dv/checkers/shr_fifo_checker.sv
dv/checkers/shr_output_checker.sv
dv/unit/output/tb_output.sv
