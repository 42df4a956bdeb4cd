rtl/topp/shr_topp_hist.sv
