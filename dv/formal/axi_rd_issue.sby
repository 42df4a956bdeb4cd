[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top shr_axi_rd_issue_formal shr_pkg.sv shr_axi_queue.sv shr_axi_rd_issue.sv shr_axi_rd_issue_formal.sv
prep -top shr_axi_rd_issue_formal

[files]
rtl/common/shr_pkg.sv
rtl/axi/shr_axi_queue.sv
rtl/axi/shr_axi_rd_issue.sv
dv/formal/shr_axi_rd_issue_formal.sv
