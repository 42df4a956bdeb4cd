rtl/topp/shr_topp_lanes.sv
