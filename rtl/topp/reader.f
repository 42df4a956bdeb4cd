rtl/topp/shr_topp_reader.sv
