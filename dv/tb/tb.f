-f dv/model/model.f
+incdir+dv/tb
dv/tb/shr_stim_pkg.sv
dv/tb/shr_tb_pkg.sv
dv/tb/tb_shr_attn.sv
