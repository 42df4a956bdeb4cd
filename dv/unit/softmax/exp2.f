rtl/common/shr_pkg.sv
rtl/common/shr_exp2_table_pkg.sv
rtl/softmax/shr_softmax_exp2.sv
dv/unit/softmax/tb_softmax_exp2.sv
