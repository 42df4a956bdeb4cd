rtl/topp/shr_topp_hist_lane.sv
rtl/topp/shr_topp_hist_scan.sv
rtl/topp/shr_topp_hist.sv
