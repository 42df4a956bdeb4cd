[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top shr_topp_buffer_formal shr_topp_pkg.sv shr_ram_1p.sv fakeram7_256x256.sv shr_topp_buffer_side.sv shr_topp_buffer_store.sv shr_topp_buffer.sv shr_topp_buffer_formal.sv
prep -top shr_topp_buffer_formal
cutpoint w:u_buffer.u_store.read_resp
opt_clean

[files]
rtl/topp/shr_topp_pkg.sv
rtl/common/shr_ram_1p.sv
rtl/macros/fakeram7_256x256.sv
rtl/topp/shr_topp_buffer_side.sv
rtl/topp/shr_topp_buffer_store.sv
rtl/topp/shr_topp_buffer.sv
dv/formal/shr_topp_buffer_formal.sv
