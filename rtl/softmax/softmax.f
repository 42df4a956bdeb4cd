rtl/softmax/shr_softmax_exp2.sv
rtl/softmax/shr_softmax.sv
