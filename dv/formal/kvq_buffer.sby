[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top shr_kvq_buffer_formal shr_kvq_pkg.sv shr_ram_1p.sv fakeram7_64x256.sv shr_kvq_buffer_store.sv shr_kvq_buffer_max.sv shr_kvq_buffer.sv shr_kvq_buffer_formal.sv
prep -top shr_kvq_buffer_formal

[files]
rtl/kvq/shr_kvq_pkg.sv
rtl/common/shr_ram_1p.sv
rtl/macros/fakeram7_64x256.sv
rtl/kvq/shr_kvq_buffer_store.sv
rtl/kvq/shr_kvq_buffer_max.sv
rtl/kvq/shr_kvq_buffer.sv
dv/formal/shr_kvq_buffer_formal.sv
