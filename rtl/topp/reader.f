rtl/topp/shr_topp_reader_sweep.sv
rtl/topp/shr_topp_reader_credit.sv
rtl/topp/shr_topp_reader_ar.sv
rtl/topp/shr_topp_reader.sv
