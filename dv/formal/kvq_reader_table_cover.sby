[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top shr_kvq_reader_table_formal shr_kvq_pkg.sv shr_kvq_reader_pkg.sv shr_kvq_reader_table.sv shr_kvq_reader_arb.sv shr_kvq_reader_table_formal.sv
prep -top shr_kvq_reader_table_formal

[files]
rtl/kvq/shr_kvq_pkg.sv
rtl/kvq/shr_kvq_reader_pkg.sv
rtl/kvq/shr_kvq_reader_table.sv
rtl/kvq/shr_kvq_reader_arb.sv
dv/formal/shr_kvq_reader_table_formal.sv
