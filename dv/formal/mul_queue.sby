[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top shr_mul_queue_formal shr_mul_queue.sv shr_queue_tracker.sv shr_mul_queue_formal.sv
prep -top shr_mul_queue_formal

[files]
rtl/mul_array/shr_mul_queue.sv
dv/formal/shr_queue_tracker.sv
dv/formal/shr_mul_queue_formal.sv
