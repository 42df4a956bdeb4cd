// Assertions on the page walker's handshakes, read order, frame queue and hazard table.
module shr_walker_checker
  import shr_pkg::*;
#(
    localparam int unsigned FRAME_HI_BITS = ADDR_W - 9
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            dispatch_ready,
    input logic                                            done_valid,
    input logic                                            rd_valid,
    input logic                                            rd_ready,
    input rd_req_t                                         rd_req,
    input logic                                            issue_load,
    input rd_req_t                                         issue_req,
    input logic                                            summary_wr_valid,
    input logic                                            summary_wr_ready,
    input wr_beat_t                                        summary_wr,
    input logic                                            list_wr_valid,
    input logic                                            list_wr_ready,
    input wr_beat_t                                        list_wr,
    input logic                                            beat_valid,
    input logic                                            beat_ready,
    input logic                                            scan_valid,
    input logic                                            scan_ready,
    input logic     [              3:0]                    fq_used,
    input logic     [              3:0]                    fq_key_lead,
    input logic                                            fq_alloc,
    input logic                                            fq_space,
    input logic     [              3:0]                    fq_alloc_ptr,
    input logic     [              3:0]                    fq_key_ptr,
    input logic     [              3:0]                    fq_value_ptr,
    input logic     [              7:0]                    fq_converted,
    input logic     [              7:0][FRAME_HI_BITS-1:0] fq_entry_frame_hi,
    input logic     [              7:0]                    fq_entry_fault,
    input page_t    [              7:0]                    fq_entry_page,
    input logic     [              7:0]                    fq_entry_last,
    input logic     [              7:0][              4:0] fq_entry_tokens,
    input logic                                            fq_key_valid,
    input logic     [FRAME_HI_BITS-1:0]                    fq_key_frame_hi,
    input logic                                            fq_key_fault,
    input page_t                                           fq_key_page,
    input logic                                            fq_key_last,
    input logic     [              4:0]                    fq_key_tokens,
    input logic     [FRAME_HI_BITS-1:0]                    fq_value_frame_hi,
    input page_t                                           fq_value_page,
    input logic                                            fq_value_last,
    input logic     [              4:0]                    fq_value_tokens,
    input logic     [         JOBS-1:0]                    hazard_valid,
    input logic     [         JOBS-1:0][FRAME_HI_BITS-1:0] hazard_frame_hi,
    input logic                                            hazard_make,
    input job_t                                            job
);

  // Properties start one edge after reset, so that $past and |=> never reach
  // back into reset or across the stopped clock before it.
  logic warm;
  logic armed;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      warm  <= 1'b0;
      armed <= 1'b0;
    end else begin
      warm  <= 1'b1;
      armed <= warm;
    end

  localparam int unsigned FRAME_SLOTS = 8;
  localparam int unsigned SUMMARY_UNITS = SUMMARY_OFFSET / 512;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  logic rd_take;
  logic after_end;
  job_t last_job;
  logic summary_hazard;

  assign rd_take = rd_valid && rd_ready;

  // QUIET IN RESET
  // Checked from the second edge of a reset on, outside the default disable.
  quiet_in_reset :
  assert property (disable iff (1'b0) !rst_n ##1 !rst_n |-> !dispatch_ready && !done_valid && !rd_valid &&
      !beat_ready && !scan_ready && !summary_wr_valid && !list_wr_valid)
  else $error("walker handshake output high in reset");

  // HANDSHAKE STABILITY
  rd_stable :
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req));
  summary_wr_stable :
  assert property (summary_wr_valid && !summary_wr_ready |=> summary_wr_valid && $stable(
      summary_wr
  ));
  list_wr_stable :
  assert property (list_wr_valid && !list_wr_ready |=> list_wr_valid && $stable(list_wr));

  // READ SHAPES
  rd_class_is_walker :
  assert property (rd_valid |-> rd_req.tag.cls != CLASS_DESC);
  end_marker_has_no_beats :
  assert property (rd_valid && rd_req.tag.cls inside {CLASS_END_ATTEND, CLASS_END_APPEND} |->
                   rd_req.len == '0);
  summary_is_one_burst :
  assert property (rd_valid && rd_req.tag.cls inside {CLASS_SUMMARY, CLASS_APPEND_SUMMARY} |->
                   rd_req.len == 3'd7 && rd_req.addr[8:0] == '0);
  burst_stays_in_512_bytes :
  assert property (rd_valid && !(rd_req.tag.cls inside {CLASS_END_ATTEND, CLASS_END_APPEND}) |->
                   {1'b0, rd_req.addr[8:6]} + {1'b0, rd_req.len} <= 4'd7);

  // JOB ORDER
  // Every read of a job comes before its end marker, and the next job starts only after it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_end <= 1'b1;
      last_job  <= '0;
    end else if (rd_take) begin
      after_end <= rd_req.tag.cls inside {CLASS_END_ATTEND, CLASS_END_APPEND};
      last_job  <= rd_req.tag.job;
    end
  end

  reads_in_job_order :
  assert property (rd_take && !after_end |-> rd_req.tag.job == last_job);

  // FRAME QUEUE
  frame_queue_bounded :
  assert property (fq_used <= 4'(FRAME_SLOTS));
  frame_queue_no_overflow :
  assert property (fq_alloc |-> fq_space);
  key_lead_bounded :
  assert property (fq_key_lead <= 4'd2);

  // The registered K and V heads must equal the entries at their pointers whenever they are read.
  logic [2:0] fq_key_slot;
  logic [2:0] fq_value_slot;
  assign fq_key_slot   = fq_key_ptr[2:0];
  assign fq_value_slot = fq_value_ptr[2:0];

  key_valid_matches_entries :
  assert property (fq_key_valid == (fq_key_ptr != fq_alloc_ptr && fq_converted[fq_key_slot]));
  key_lead_matches_pointers :
  assert property (fq_key_lead == fq_key_ptr - fq_value_ptr);
  key_head_matches_entry :
  assert property (fq_key_valid |->
                   fq_key_frame_hi == fq_entry_frame_hi[fq_key_slot] &&
                   fq_key_fault == fq_entry_fault[fq_key_slot] &&
                   fq_key_page == fq_entry_page[fq_key_slot] &&
                   fq_key_last == fq_entry_last[fq_key_slot] &&
                   fq_key_tokens == fq_entry_tokens[fq_key_slot]);
  value_head_matches_entry :
  assert property (fq_key_lead != '0 |->
                   fq_value_frame_hi == fq_entry_frame_hi[fq_value_slot] &&
                   fq_value_page == fq_entry_page[fq_value_slot] &&
                   fq_value_last == fq_entry_last[fq_value_slot] &&
                   fq_value_tokens == fq_entry_tokens[fq_value_slot]);

  // HAZARD TABLE
  always_comb begin
    summary_hazard = 1'b0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (hazard_valid[entry] && job_t'(entry) != job &&
          hazard_frame_hi[entry] + FRAME_HI_BITS'(SUMMARY_UNITS) ==
          issue_req.addr[ADDR_W-1:9]) begin
        summary_hazard = 1'b1;
      end
    end
  end

  // The table has one entry per job tag, so it can hold no more than four; an entry must
  // never be made again while it is still set.
  hazard_entry_not_reused :
  assert property (hazard_make |-> !hazard_valid[job]);
  no_summary_read_on_hazard :
  assert property (issue_load &&
                   issue_req.tag.cls inside {CLASS_SUMMARY, CLASS_APPEND_SUMMARY} |->
                   !summary_hazard);

  // COVERAGE OF THE STALLS
  hazard_stall_seen :
  cover property (hazard_valid != '0 && !issue_load);
  stream_backpressure_seen :
  cover property (beat_valid && !beat_ready);
  scan_backpressure_seen :
  cover property (scan_valid && !scan_ready);

endmodule

bind shr_walker shr_walker_checker u_walker_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .dispatch_ready   (walker_fe_dispatch_ready),
    .done_valid       (walker_fe_done_valid),
    .rd_valid         (walker_axi_rd_valid),
    .rd_ready         (axi_walker_rd_ready),
    .rd_req           (walker_axi_rd_req),
    .issue_load       (u_issue.issue_load),
    .issue_req        (u_issue.issue_req),
    .summary_wr_valid (walker_axi_summary_wr_valid),
    .summary_wr_ready (axi_walker_summary_wr_ready),
    .summary_wr       (walker_axi_summary_wr),
    .list_wr_valid    (walker_axi_list_wr_valid),
    .list_wr_ready    (axi_walker_list_wr_ready),
    .list_wr          (walker_axi_list_wr),
    .beat_valid       (axi_walker_beat_valid),
    .beat_ready       (walker_axi_beat_ready),
    .scan_valid       (topk_walker_scan_valid),
    .scan_ready       (walker_topk_scan_ready),
    .fq_used          (u_frame_queue.used),
    .fq_key_lead      (fq_key_lead),
    .fq_alloc         (produce),
    .fq_space         (fq_space),
    .fq_alloc_ptr     (u_frame_queue.alloc_ptr),
    .fq_key_ptr       (u_frame_queue.key_ptr),
    .fq_value_ptr     (u_frame_queue.value_ptr),
    .fq_converted     (u_frame_queue.entry_converted),
    .fq_entry_frame_hi(u_frame_queue.entry_frame_hi),
    .fq_entry_fault   (u_frame_queue.entry_fault),
    .fq_entry_page    (u_frame_queue.entry_page),
    .fq_entry_last    (u_frame_queue.entry_last),
    .fq_entry_tokens  (u_frame_queue.entry_tokens),
    .fq_key_valid     (fq_key_valid),
    .fq_key_frame_hi  (fq_key_frame_hi),
    .fq_key_fault     (fq_key_fault),
    .fq_key_page      (fq_key_page),
    .fq_key_last      (fq_key_last),
    .fq_key_tokens    (fq_key_tokens),
    .fq_value_frame_hi(fq_value_frame_hi),
    .fq_value_page    (fq_value_page),
    .fq_value_last    (fq_value_last),
    .fq_value_tokens  (fq_value_tokens),
    .hazard_valid     (u_hazard.valid_q),
    .hazard_frame_hi  (hazard_frame_hi_q),
    .hazard_make      (app_key_issue),
    .job              (job_q)
);
