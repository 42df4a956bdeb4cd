[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top shr_topp_hist_lane_formal shr_topp_pkg.sv shr_ram_1r1w.sv fakeregfile_128x64.sv shr_topp_hist_lane.sv shr_topp_hist_lane_formal.sv
prep -top shr_topp_hist_lane_formal
setundef -anyseq

[files]
rtl/topp/shr_topp_pkg.sv
rtl/common/shr_ram_1r1w.sv
rtl/macros/fakeregfile_128x64.sv
rtl/topp/shr_topp_hist_lane.sv
dv/formal/shr_topp_hist_lane_formal.sv
