[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top shr_kvq_quant_ring_formal shr_kvq_pkg.sv shr_fifo.sv shr_delay_line.sv shr_kvq_quant_scale.sv shr_kvq_quant_lane.sv shr_kvq_quant_summary.sv shr_kvq_quant_beats.sv shr_kvq_quant.sv shr_kvq_quant_ring_formal.sv
prep -top shr_kvq_quant_ring_formal

[files]
rtl/kvq/shr_kvq_pkg.sv
rtl/common/shr_fifo.sv
rtl/common/shr_delay_line.sv
rtl/kvq/shr_kvq_quant_scale.sv
rtl/kvq/shr_kvq_quant_lane.sv
rtl/kvq/shr_kvq_quant_summary.sv
rtl/kvq/shr_kvq_quant_beats.sv
rtl/kvq/shr_kvq_quant.sv
dv/formal/shr_kvq_quant_ring_formal.sv
