[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top shr_axi_queue_formal shr_axi_queue.sv shr_axi_queue_formal.sv
prep -top shr_axi_queue_formal

[files]
rtl/axi/shr_axi_queue.sv
dv/formal/shr_axi_queue_formal.sv
