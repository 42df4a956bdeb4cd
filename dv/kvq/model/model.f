+incdir+dv/kvq/model
dv/kvq/model/shr_kvq_model_pkg.sv
