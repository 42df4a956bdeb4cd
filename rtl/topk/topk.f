rtl/topk/shr_topk_pkg.sv
rtl/topk/shr_topk_level.sv
rtl/topk/shr_topk_tail.sv
rtl/topk/shr_topk_heap.sv
rtl/topk/shr_topk_bitmap.sv
rtl/topk/shr_topk.sv
