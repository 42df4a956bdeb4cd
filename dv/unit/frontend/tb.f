rtl/common/shr_pkg.sv
rtl/common/shr_apb_access.sv
rtl/common/shr_ring_regs_pkg.sv
rtl/common/shr_ring_regs.sv
rtl/common/shr_desc_ring.sv
rtl/common/shr_comp_ring.sv
rtl/common/shr_comp_record.sv
rtl/common/shr_irq_regs.sv
rtl/common/shr_err_capture.sv
rtl/common/shr_clock_enable.sv
rtl/common/shr_halt_control.sv
rtl/common/shr_job_pointers.sv
-f rtl/frontend/frontend.f
dv/checkers/shr_frontend_checker.sv
dv/unit/frontend/tb_frontend.sv
