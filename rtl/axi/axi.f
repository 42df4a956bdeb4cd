rtl/axi/shr_axi_queue.sv
rtl/axi/shr_axi_rd_issue.sv
rtl/axi/shr_axi_rob.sv
rtl/axi/shr_axi_write.sv
rtl/axi/shr_axi.sv
