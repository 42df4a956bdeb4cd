[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top shr_walker_hazard_formal shr_pkg.sv shr_walker_hazard.sv shr_walker_hazard_formal.sv
prep -top shr_walker_hazard_formal

[files]
rtl/common/shr_pkg.sv
rtl/walker/shr_walker_hazard.sv
dv/formal/shr_walker_hazard_formal.sv
