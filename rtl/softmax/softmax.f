rtl/softmax/shr_softmax.sv
