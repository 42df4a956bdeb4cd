-f rtl/common/common.f
-f rtl/macros/macros.f
dv/checkers/shr_fifo_checker.sv
dv/checkers/shr_queue_checker.sv
dv/unit/common/tb_fifo_probe.sv
dv/unit/common/tb_control_probe.sv
dv/unit/common/tb_ram_probe.sv
dv/unit/common/tb_common.sv
