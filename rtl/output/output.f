rtl/output/shr_output.sv
