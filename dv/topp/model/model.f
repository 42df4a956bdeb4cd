+incdir+dv/model
+incdir+dv/topp/model
dv/topp/model/shr_topp_model_pkg.sv
