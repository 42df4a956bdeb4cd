+incdir+dv/common
dv/common/shr_axi_if.sv
dv/common/shr_apb_if.sv
dv/common/shr_dv_pkg.sv
dv/common/shr_power_core.sv
