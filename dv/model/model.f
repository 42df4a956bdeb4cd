-f dv/common/common.f
+incdir+dv/model
dv/model/shr_model_pkg.sv
