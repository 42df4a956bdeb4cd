-f rtl/common/common.f
-f rtl/frontend/frontend.f
-f rtl/walker/walker.f
-f rtl/axi/axi.f
-f rtl/mul_array/mul_array.f
-f rtl/topk/topk.f
-f rtl/softmax/softmax.f
-f rtl/output/output.f
rtl/top/shr_attn.sv
