[options]
mode cover
depth 16

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -G SLOTS=2 -G LEN_LIMIT=1 --top shr_axi_rob_formal shr_pkg.sv shr_ram_1p.sv shr_axi_queue.sv shr_axi_rd_issue.sv shr_axi_rob.sv shr_axi_rob_formal.sv
prep -top shr_axi_rob_formal

[files]
rtl/common/shr_pkg.sv
rtl/common/shr_ram_1p.sv
rtl/axi/shr_axi_queue.sv
rtl/axi/shr_axi_rd_issue.sv
rtl/axi/shr_axi_rob.sv
dv/formal/shr_axi_rob_formal.sv
