[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top shr_axi_queue_formal shr_axi_queue.sv shr_queue_tracker.sv shr_axi_queue_formal.sv
prep -top shr_axi_queue_formal

[files]
rtl/axi/shr_axi_queue.sv
dv/formal/shr_queue_tracker.sv
dv/formal/shr_axi_queue_formal.sv
