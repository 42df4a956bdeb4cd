rtl/topp/shr_topp_weight_pkg.sv
rtl/topp/shr_topp_lanes_max.sv
rtl/topp/shr_topp_lane.sv
rtl/topp/shr_topp_lanes.sv
