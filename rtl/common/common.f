rtl/common/shr_pkg.sv
rtl/common/shr_fp_pkg.sv
rtl/common/shr_exp2_table_pkg.sv
rtl/common/shr_fp32_add.sv
rtl/common/shr_lane_mul.sv
rtl/common/shr_fp32_mul.sv
rtl/common/shr_ram_1p.sv
rtl/common/shr_clock_gate.sv
rtl/common/shr_reset_sync.sv
rtl/common/shr_delay_line.sv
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
rtl/common/shr_ram_1r1w.sv
