rtl/topp/shr_topp_buffer.sv
