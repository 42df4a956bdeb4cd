[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top shr_topp_frontend shr_pkg.sv shr_fifo.sv shr_apb_access.sv shr_ring_regs_pkg.sv shr_ring_regs.sv shr_desc_ring.sv shr_comp_ring.sv shr_comp_record.sv shr_irq_regs.sv shr_err_capture.sv shr_clock_enable.sv shr_halt_control.sv shr_job_pointers.sv shr_topp_pkg.sv shr_topp_frontend_pkg.sv shr_topp_frontend_check.sv shr_topp_frontend_write.sv shr_topp_frontend_errors.sv shr_topp_frontend.sv shr_topp_frontend_jobs_formal.sv shr_jobs_formal_model.sv
prep -top shr_topp_frontend

[files]
rtl/common/shr_pkg.sv
rtl/common/shr_fifo.sv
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
rtl/topp/shr_topp_pkg.sv
rtl/topp/shr_topp_frontend_pkg.sv
rtl/topp/shr_topp_frontend_check.sv
rtl/topp/shr_topp_frontend_write.sv
rtl/topp/shr_topp_frontend_errors.sv
rtl/topp/shr_topp_frontend.sv
dv/formal/shr_topp_frontend_jobs_formal.sv
dv/formal/shr_jobs_formal_model.sv
