rtl/output/shr_output_recip.sv
rtl/output/shr_output_writer.sv
rtl/output/shr_output.sv
