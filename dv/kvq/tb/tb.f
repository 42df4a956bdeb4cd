-f dv/common/common.f
-f dv/kvq/model/model.f
+incdir+dv/kvq/tb
dv/kvq/tb/shr_kvq_tb_pkg.sv
dv/kvq/tb/tb_shr_kvq.sv
