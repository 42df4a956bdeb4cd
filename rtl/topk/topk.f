rtl/topk/shr_topk.sv
