[options]
mode prove
depth 14

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G CHECK_RETIRE=1 --top shr_kvq_writer_jobs_formal shr_kvq_pkg.sv shr_fifo.sv shr_kvq_writer.sv shr_kvq_writer_jobs_formal.sv
prep -top shr_kvq_writer_jobs_formal

[files]
rtl/kvq/shr_kvq_pkg.sv
rtl/common/shr_fifo.sv
rtl/kvq/shr_kvq_writer.sv
dv/formal/shr_kvq_writer_jobs_formal.sv
