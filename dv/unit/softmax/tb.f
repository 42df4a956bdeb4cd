-f rtl/common/common.f
-f rtl/softmax/softmax.f
dv/checkers/shr_fifo_checker.sv
dv/checkers/shr_softmax_checker.sv
dv/unit/softmax/tb_softmax.sv
