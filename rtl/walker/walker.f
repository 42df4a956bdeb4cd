rtl/walker/shr_walker_skid.sv
rtl/walker/shr_walker_frame_addr.sv
rtl/walker/shr_walker_frame_queue.sv
rtl/walker/shr_walker_page_list.sv
rtl/walker/shr_walker_merge.sv
rtl/walker/shr_walker_pass1.sv
rtl/walker/shr_walker_hazard.sv
rtl/walker/shr_walker_issue.sv
rtl/walker/shr_walker.sv
