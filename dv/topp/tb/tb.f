-f dv/common/common.f
-f dv/topp/model/model.f
+incdir+dv/topp/tb
dv/topp/tb/shr_topp_tb_pkg.sv
dv/topp/tb/tb_shr_topp.sv
