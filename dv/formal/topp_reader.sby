[options]
mode prove
depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top shr_topp_reader_formal shr_topp_pkg.sv shr_topp_reader_sweep.sv shr_topp_reader_credit.sv shr_topp_reader_ar.sv shr_topp_reader.sv shr_topp_reader_formal.sv
prep -top shr_topp_reader_formal

[files]
rtl/topp/shr_topp_pkg.sv
rtl/topp/shr_topp_reader_sweep.sv
rtl/topp/shr_topp_reader_credit.sv
rtl/topp/shr_topp_reader_ar.sv
rtl/topp/shr_topp_reader.sv
dv/formal/shr_topp_reader_formal.sv
