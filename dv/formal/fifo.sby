[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top shr_fifo_formal shr_fifo.sv shr_fifo_formal.sv
prep -top shr_fifo_formal

[files]
rtl/common/shr_fifo.sv
dv/formal/shr_fifo_formal.sv
