// Assertions on the walker's handshakes, read order, frame queue, hazard table and selector items.
module shr_walker_checker
  import shr_pkg::*;
  import shr_mul_pkg::SCORE_DEPTH;
#(
    parameter  int unsigned STREAMS_MAX       = 12,
    parameter  int unsigned STREAM_COUNT_BITS = 4,
    localparam int unsigned FRAME_HI_BITS     = ADDR_W - 9
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   dispatch_ready,
    input logic                                                   done_valid,
    input logic                                                   rd_valid,
    input logic                                                   rd_ready,
    input rd_req_t                                                rd_req,
    input logic                                                   issue_load,
    input rd_req_t                                                issue_req,
    input logic                                                   summary_wr_valid,
    input logic                                                   summary_wr_ready,
    input wr_beat_t                                               summary_wr,
    input logic                                                   list_wr_valid,
    input logic                                                   list_wr_ready,
    input wr_beat_t                                               list_wr,
    input logic                                                   beat_valid,
    input logic                                                   beat_ready,
    input logic                                                   scan_valid,
    input logic                                                   scan_ready,
    input logic                                                   job_start,
    input job_params_t                                            job_params,
    input logic                                                   issuing_live,
    input logic                                                   issuing_pass2,
    input logic                                                   aborted,
    input logic                                                   scan_head_valid,
    input logic                                                   scan_head_pop,
    input scan_t                                                  scan_head,
    input logic                                                   producer_scan,
    input logic                                                   produce,
    input page_t                                                  produce_page,
    input logic        [STREAM_COUNT_BITS-1:0]                    stream_count,
    input logic        [                  3:0]                    fq_used,
    input logic        [                  3:0]                    fq_key_lead,
    input logic                                                   fq_alloc,
    input logic                                                   fq_space,
    input logic        [                  3:0]                    fq_alloc_ptr,
    input logic        [                  3:0]                    fq_key_ptr,
    input logic        [                  3:0]                    fq_value_ptr,
    input logic        [                  7:0]                    fq_converted,
    input logic        [                  7:0][FRAME_HI_BITS-1:0] fq_entry_frame_hi,
    input logic        [                  7:0]                    fq_entry_fault,
    input page_t       [                  7:0]                    fq_entry_page,
    input logic        [                  7:0]                    fq_entry_last,
    input logic        [                  7:0][              4:0] fq_entry_tokens,
    input logic                                                   fq_key_valid,
    input logic        [    FRAME_HI_BITS-1:0]                    fq_key_frame_hi,
    input logic                                                   fq_key_fault,
    input page_t                                                  fq_key_page,
    input logic                                                   fq_key_last,
    input logic        [                  4:0]                    fq_key_tokens,
    input logic        [    FRAME_HI_BITS-1:0]                    fq_value_frame_hi,
    input page_t                                                  fq_value_page,
    input logic                                                   fq_value_last,
    input logic        [                  4:0]                    fq_value_tokens,
    input logic        [             JOBS-1:0]                    hazard_valid,
    input logic        [             JOBS-1:0][FRAME_HI_BITS-1:0] hazard_frame_hi,
    input logic                                                   hazard_make,
    input logic        [    FRAME_HI_BITS-1:0]                    hazard_make_frame_hi,
    input logic                                                   hazard_clear_valid,
    input job_t                                                   hazard_clear_job,
    input logic        [    FRAME_HI_BITS-1:0]                    hazard_summary_frame_hi,
    input logic                                                   hazard_summary_hit,
    input logic        [    FRAME_HI_BITS-1:0]                    hazard_append_frame_hi,
    input logic                                                   hazard_append_hit,
    input job_t                                                   job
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

  // HAZARD LOOKUPS AGAINST A MODEL OF THE ENTRIES
  // An entry lives from the make to the clear of its job; both lookups must see exactly the
  // live entries of other jobs, so no summary read passes a live append and none waits on a
  // cleared one.
  logic [JOBS-1:0] model_live;
  logic [JOBS-1:0][FRAME_HI_BITS-1:0] model_frame_hi;
  logic model_summary_hit;
  logic model_append_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_live <= '0;
    end else begin
      if (hazard_clear_valid) model_live[hazard_clear_job] <= 1'b0;
      if (hazard_make) model_live[job] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hazard_make) model_frame_hi[job] <= hazard_make_frame_hi;
  end

  always_comb begin
    model_summary_hit = 1'b0;
    model_append_hit  = 1'b0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (model_live[entry] && job_t'(entry) != job) begin
        if (model_frame_hi[entry] == hazard_summary_frame_hi) model_summary_hit = 1'b1;
        if (model_frame_hi[entry] == hazard_append_frame_hi) model_append_hit = 1'b1;
      end
    end
  end

  hazard_make_clear_apart :
  assert property (hazard_make && hazard_clear_valid |-> hazard_clear_job != job);
  hazard_summary_lookup :
  assert property (hazard_summary_hit == model_summary_hit);
  hazard_append_lookup :
  assert property (hazard_append_hit == model_append_hit);
  hazard_entry_clears :
  assert property (hazard_clear_valid && !(hazard_make && hazard_clear_job == job) |=>
                   !hazard_valid[$past(
      hazard_clear_job
  )]);

  // SELECTION STREAMS
  // Every attend job gets exactly one stream of selector items, in job order, closed by its one
  // item with last set (the abort item for a full-select job). The model keeps the tags of the
  // open streams, oldest first, and every item must carry the tag of the oldest. A tag is freed
  // once the job's record is written, which can come before its stream closes, so an item is the
  // live job's own only while the live job's stream is the only one open.
  localparam int unsigned MODEL_SLOTS = 32;
  localparam int unsigned SLOT_BITS = $clog2(MODEL_SLOTS);
  localparam int unsigned OPEN_BITS = SLOT_BITS + 1;

  // The walker's bound must cover the score queue that the multiply array is built with.
  if (STREAMS_MAX < JOBS + SCORE_DEPTH + 3 || STREAMS_MAX >= 2 ** STREAM_COUNT_BITS ||
      STREAMS_MAX >= MODEL_SLOTS)
  begin : g_bad_stream_bound
    $error(
        "open-stream bound %0d does not fit %0d tags and a score queue of %0d",
        STREAMS_MAX,
        JOBS,
        SCORE_DEPTH
    );
  end

  job_t                   model_tag         [MODEL_SLOTS];
  logic [MODEL_SLOTS-1:0] model_full_select;
  logic [  SLOT_BITS-1:0] model_oldest;
  logic [  OPEN_BITS-1:0] model_open;
  logic                   live_open;
  logic                   attend_start;
  logic                   head_closes;
  logic [  SLOT_BITS-1:0] model_newest;
  logic                   own_head;
  logic                   own_last_pop;

  assign attend_start = job_start && job_params.opcode == OP_ATTEND;
  assign head_closes = scan_head_valid && scan_head_pop && scan_head.last && model_open != '0;
  assign model_newest = model_oldest + SLOT_BITS'(model_open);
  assign own_head = scan_head_valid && model_open == OPEN_BITS'(1) && live_open &&
      scan_head.job == job && issuing_live && !aborted;
  assign own_last_pop = own_head && scan_head_pop && scan_head.last && issuing_pass2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_oldest <= '0;
      model_open <= '0;
      live_open <= 1'b0;
    end else begin
      model_open <= model_open + OPEN_BITS'(attend_start) - OPEN_BITS'(head_closes);
      if (head_closes) model_oldest <= model_oldest + SLOT_BITS'(1);
      if (job_start) live_open <= attend_start;
      else if (head_closes && model_open == OPEN_BITS'(1)) live_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (attend_start) begin
      model_tag[model_newest] <= job;
      model_full_select[model_newest] <= job_params.full_select;
    end
  end

  // Items leave the selector in job order, one stream after another.
  item_of_oldest_stream :
  assert property (scan_head_valid |-> model_open != '0 && scan_head.job == model_tag[model_oldest])
  else
    $error(
        "selector item of tag %0d while the oldest open stream has tag %0d",
        scan_head.job,
        model_tag[model_oldest]
    );

  // The producer moves past the selector's pages only on the live job's own last item.
  producer_leaves_scan_on_own_last :
  assert property (producer_scan && !job_start && !own_last_pop |=> producer_scan)
  else $error("walker producer left its selector stage without its own last item");

  // A selector page goes to the frame queue only as the live job's head item, popped with it.
  producer_page_is_own_head :
  assert property (produce && producer_scan |->
                   own_head && scan_head_pop && !scan_head.none && produce_page == scan_head.page)
  else $error("walker produced a selector page that is not the live job's head item");

  // An item of an earlier stream is dropped at once and never waits for the live job.
  foreign_item_dropped :
  assert property (scan_head_valid && !own_head |-> scan_head_pop)
  else $error("walker held a selector item that is not the live job's own");

  streams_bounded :
  assert property (model_open <= OPEN_BITS'(STREAMS_MAX))
  else $error("%0d selection streams open, more than the bound of %0d", model_open, STREAMS_MAX);
  stream_count_matches_model :
  assert property (OPEN_BITS'(stream_count) == model_open)
  else $error("walker counts %0d open selection streams, the model %0d", stream_count, model_open);

  // COVERAGE OF THE STALLS
  hazard_stall_seen :
  cover property (hazard_valid != '0 && !issue_load);
  stream_backpressure_seen :
  cover property (beat_valid && !beat_ready);
  scan_backpressure_seen :
  cover property (scan_valid && !scan_ready);
  earlier_stream_seen :
  cover property (model_open > OPEN_BITS'(1) && live_open && issuing_live);
  full_select_abort_dropped :
  cover property (head_closes && scan_head.none && model_full_select[model_oldest]);

endmodule

bind shr_walker shr_walker_checker #(
    .STREAMS_MAX      (STREAMS_MAX),
    .STREAM_COUNT_BITS(STREAM_COUNT_BITS)
) u_walker_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .dispatch_ready         (walker_fe_dispatch_ready),
    .done_valid             (walker_fe_done_valid),
    .rd_valid               (walker_axi_rd_valid),
    .rd_ready               (axi_walker_rd_ready),
    .rd_req                 (walker_axi_rd_req),
    .issue_load             (u_issue.issue_load),
    .issue_req              (u_issue.issue_req),
    .summary_wr_valid       (walker_axi_summary_wr_valid),
    .summary_wr_ready       (axi_walker_summary_wr_ready),
    .summary_wr             (walker_axi_summary_wr),
    .list_wr_valid          (walker_axi_list_wr_valid),
    .list_wr_ready          (axi_walker_list_wr_ready),
    .list_wr                (walker_axi_list_wr),
    .beat_valid             (axi_walker_beat_valid),
    .beat_ready             (walker_axi_beat_ready),
    .scan_valid             (topk_walker_scan_valid),
    .scan_ready             (walker_topk_scan_ready),
    .job_start              (state_q == ST_PREP),
    .job_params             (params_q),
    .issuing_live           (state_q inside {ST_QUERY, ST_PASS1, ST_PASS2}),
    .issuing_pass2          (state_q == ST_PASS2),
    .aborted                (abort_q),
    .scan_head_valid        (scan_valid),
    .scan_head_pop          (scan_pop),
    .scan_head              (scan_head),
    .producer_scan          (prod_q == PROD_SCAN),
    .produce                (produce),
    .produce_page           (cand_page),
    .stream_count           (scan_open_q),
    .fq_used                (u_frame_queue.used),
    .fq_key_lead            (fq_key_lead),
    .fq_alloc               (produce),
    .fq_space               (fq_space),
    .fq_alloc_ptr           (u_frame_queue.alloc_ptr),
    .fq_key_ptr             (u_frame_queue.key_ptr),
    .fq_value_ptr           (u_frame_queue.value_ptr),
    .fq_converted           (u_frame_queue.entry_converted),
    .fq_entry_frame_hi      (u_frame_queue.entry_frame_hi),
    .fq_entry_fault         (u_frame_queue.entry_fault),
    .fq_entry_page          (u_frame_queue.entry_page),
    .fq_entry_last          (u_frame_queue.entry_last),
    .fq_entry_tokens        (u_frame_queue.entry_tokens),
    .fq_key_valid           (fq_key_valid),
    .fq_key_frame_hi        (fq_key_frame_hi),
    .fq_key_fault           (fq_key_fault),
    .fq_key_page            (fq_key_page),
    .fq_key_last            (fq_key_last),
    .fq_key_tokens          (fq_key_tokens),
    .fq_value_frame_hi      (fq_value_frame_hi),
    .fq_value_page          (fq_value_page),
    .fq_value_last          (fq_value_last),
    .fq_value_tokens        (fq_value_tokens),
    .hazard_valid           (u_hazard.valid_q),
    .hazard_frame_hi        (hazard_frame_hi_q),
    .hazard_make            (app_key_issue),
    .hazard_make_frame_hi   (u_hazard.make_frame_hi),
    .hazard_clear_valid     (hazard_clear_valid),
    .hazard_clear_job       (hazard_clear_job),
    .hazard_summary_frame_hi(u_hazard.summary_frame_hi),
    .hazard_summary_hit     (p1_sum_hazard),
    .hazard_append_frame_hi (u_hazard.append_frame_hi),
    .hazard_append_hit      (app_sum_hazard),
    .job                    (job_q)
);
