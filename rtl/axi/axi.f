rtl/axi/shr_axi.sv
