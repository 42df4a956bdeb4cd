-f rtl/common/common.f
rtl/kvq/shr_kvq_pkg.sv
rtl/kvq/shr_kvq_frontend_pkg.sv
rtl/kvq/shr_kvq_frontend_check.sv
rtl/kvq/shr_kvq_frontend.sv
rtl/kvq/shr_kvq_reader_pkg.sv
rtl/kvq/shr_kvq_reader_frame.sv
rtl/kvq/shr_kvq_reader_table.sv
rtl/kvq/shr_kvq_reader_pages.sv
rtl/kvq/shr_kvq_reader_issue.sv
rtl/kvq/shr_kvq_reader_arb.sv
rtl/kvq/shr_kvq_reader.sv
rtl/kvq/shr_kvq_buffer_max.sv
rtl/kvq/shr_kvq_buffer_store.sv
rtl/kvq/shr_kvq_buffer.sv
rtl/kvq/shr_kvq_quant_scale.sv
rtl/kvq/shr_kvq_quant_lane.sv
rtl/kvq/shr_kvq_quant_summary.sv
rtl/kvq/shr_kvq_quant_beats.sv
rtl/kvq/shr_kvq_quant.sv
rtl/kvq/shr_kvq_writer.sv
rtl/kvq/shr_kvq.sv
