+incdir+dv/model
dv/model/shr_model_pkg.sv
