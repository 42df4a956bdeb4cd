[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top shr_fifo_formal shr_fifo.sv shr_queue_tracker.sv shr_fifo_formal.sv
prep -top shr_fifo_formal

[files]
rtl/common/shr_fifo.sv
dv/formal/shr_queue_tracker.sv
dv/formal/shr_fifo_formal.sv
