rtl/walker/shr_walker.sv
