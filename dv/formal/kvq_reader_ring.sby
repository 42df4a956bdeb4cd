[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top shr_kvq_reader_ring_formal shr_kvq_pkg.sv shr_kvq_reader_pkg.sv shr_kvq_reader_issue.sv shr_kvq_reader_ring_formal.sv
prep -top shr_kvq_reader_ring_formal

[files]
rtl/kvq/shr_kvq_pkg.sv
rtl/kvq/shr_kvq_reader_pkg.sv
rtl/kvq/shr_kvq_reader_issue.sv
dv/formal/shr_kvq_reader_ring_formal.sv
