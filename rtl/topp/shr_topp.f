-f rtl/common/common.f
rtl/topp/shr_topp_pkg.sv
-f rtl/topp/frontend.f
-f rtl/topp/reader.f
-f rtl/topp/buffer.f
-f rtl/topp/lanes.f
-f rtl/topp/hist.f
-f rtl/topp/select.f
rtl/topp/shr_topp.sv
