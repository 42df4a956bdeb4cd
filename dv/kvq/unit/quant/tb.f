-f rtl/common/common.f
rtl/kvq/shr_kvq_pkg.sv
-y rtl/kvq
+libext+.sv
rtl/kvq/shr_kvq_quant.sv
-f dv/kvq/model/model.f
dv/kvq/model/shr_kvq_stim_pkg.sv
dv/kvq/unit/quant/tb_kvq_quant_pkg.sv
dv/kvq/unit/quant/tb_kvq_quant.sv
