-f rtl/common/common.f
-f rtl/macros/macros.f
rtl/topp/shr_topp_pkg.sv
-f rtl/topp/hist.f
dv/checkers/shr_topp_hist_lane_checker.sv
dv/checkers/shr_topp_hist_checker.sv
-f dv/common/common.f
dv/topp/unit/hist/tb_topp_hist_pkg.sv
dv/topp/unit/hist/tb_topp_hist.sv
