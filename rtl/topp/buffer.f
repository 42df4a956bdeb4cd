rtl/topp/shr_topp_buffer_side.sv
rtl/topp/shr_topp_buffer_store.sv
rtl/topp/shr_topp_buffer.sv
