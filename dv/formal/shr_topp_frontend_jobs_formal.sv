// Formal properties of the sampler front end's job table, bound into the front end with free ports.
module shr_topp_frontend_jobs_formal
  import shr_topp_pkg::*;
  import shr_topp_frontend_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  take,
    input ring_index_t                           take_index,
    input job_t                                  job_alloc,
    input job_t                                  job_dispatch,
    input logic                                  record_issue,
    input job_t                                  job_write,
    input job_t                                  job_retire,
    input logic           [   JOB_COUNT_W-1:0]   jobs_count,
    input logic           [   JOB_COUNT_W-1:0]   jobs_undispatched,
    input logic           [   JOB_COUNT_W-1:0]   jobs_unwritten,
    input logic           [RECORD_COUNT_W-1:0]   records_unanswered,
    input logic           [RECORD_COUNT_W-1:0]   tracked_count,
    input logic           [          JOBS-1:0]   job_done,
    input topp_job_t      [          JOBS-1:0]   job_params,
    input job_record_t    [          JOBS-1:0]   job_record,
    input logic                                  dispatch_valid,
    input logic                                  dispatch_ready,
    input job_t                                  dispatch_job,
    input logic                                  result_valid,
    input job_t                                  result_job,
    input logic                                  aw_valid,
    input logic                                  w_valid,
    input logic                                  w_ready,
    input ring_index_t                           w_index,
    input logic                                  b_valid,
    input logic                                  b_ready,
    input job_t                                  b_tag_job,
    input logic           [$bits(record_tag_t)-1:0] tracker_entries[RECORDS_OPEN],
    input logic           [                 1:0] tracker_read,
    input logic           [                 1:0] tracker_write,
    input logic                                  tracker_push_ready,
    input logic                                  tracker_pop_valid
);

  localparam int unsigned INDEX_BITS = JOB_W + 2;

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // JOB MODEL
  // A tag is free again once its record is issued. Every dispatched job gets one result from
  // the selector, in dispatch order, failed jobs included.
  logic [JOBS-1:0] entry_taken;
  logic [JOBS-1:0] entry_done;
  logic [JOBS-1:0][INDEX_BITS-1:0] entry_index;
  logic [JOBS-1:0][JOB_COUNT_W-1:0] entry_offset;
  logic [INDEX_BITS-1:0] take_count;
  logic [INDEX_BITS-1:0] issue_count;
  logic [INDEX_BITS-1:0] answer_count;
  logic [INDEX_BITS-1:0] held_base;
  logic [JOBS-1:0] done_set;
  logic answer;

  assign answer = b_valid && b_ready;

  always_comb begin
    done_set = '0;
    if (result_valid) done_set[result_job] = 1'b1;
  end

  shr_jobs_formal_model #(
      .JOBS         (JOBS),
      .TAG_W        (JOB_W),
      .COUNT_W      (JOB_COUNT_W),
      .FREE_AT_ISSUE(1'b1)
  ) u_model (
      .clk           (clk),
      .rst_n         (rst_n),
      .started       (started),
      .take          (take),
      .job_alloc     (job_alloc),
      .take_done     (1'b0),
      .done_set      (done_set),
      .record_issue  (record_issue),
      .job_write     (job_write),
      .answer        (answer),
      .job_retire    (job_retire),
      .jobs_count    (jobs_count),
      .jobs_unwritten(jobs_unwritten),
      .job_done      (job_done),
      .entry_taken   (entry_taken),
      .entry_done    (entry_done),
      .entry_index   (entry_index),
      .entry_offset  (entry_offset),
      .take_count    (take_count),
      .issue_count   (issue_count),
      .answer_count  (answer_count),
      .held_base     (held_base)
  );

  logic [JOBS-1:0] entry_dispatched;
  ring_index_t [JOBS-1:0] entry_desc;
  logic [INDEX_BITS-1:0] dispatch_count;
  logic [INDEX_BITS-1:0] done_count;
  logic [INDEX_BITS-1:0] send_count;
  logic dispatch_take;
  logic send;
  ring_index_t issued_desc;  // descriptor of the record on AW and W

  assign dispatch_take = dispatch_valid && dispatch_ready;
  assign send = w_valid && w_ready;

  // ENVIRONMENT
  // The selector reports each dispatched job once, in dispatch order. A B response comes
  // only for a record beat already sent.
  always_comb begin
    if (result_valid) begin
      assume (entry_taken[result_job] && entry_dispatched[result_job]);
      assume (!entry_done[result_job]);
      assume (entry_index[result_job] == done_count);
    end
    if (b_valid) assume (answer_count != send_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_dispatched <= '0;
      dispatch_count <= '0;
      done_count <= '0;
      send_count <= '0;
    end else begin
      if (take) begin
        entry_dispatched[job_alloc] <= 1'b0;
        entry_desc[job_alloc] <= take_index;
      end
      if (dispatch_take) begin
        entry_dispatched[dispatch_job] <= 1'b1;
        dispatch_count <= dispatch_count + 1'b1;
      end
      if (result_valid) done_count <= done_count + 1'b1;
      if (record_issue) issued_desc <= entry_desc[job_write];
      if (send) send_count <= send_count + 1'b1;
    end
  end

  // PROPERTIES
  // Each is a clocked assertion of one expression, so the proof and a simulator read the same
  // text. The induction aids below them are immediate assertions.
  logic dispatch_in_order;
  logic record_in_order;
  logic record_own_index;
  logic answer_in_order;
  logic tags_bounded;

  always_comb begin
    // jobs are dispatched in take order, each once
    dispatch_in_order = !dispatch_take || (entry_taken[dispatch_job] &&
        !entry_dispatched[dispatch_job] && entry_index[dispatch_job] == dispatch_count);

    // records issue in take order, each once, for a job that has its result
    record_in_order = !record_issue || (entry_taken[job_write] && entry_done[job_write] &&
        entry_index[job_write] == issue_count);

    // the record on W is the last one issued and carries its own job's descriptor index
    record_own_index = !w_valid || (INDEX_BITS'(issue_count - send_count) == INDEX_BITS'(1) &&
        w_index == issued_desc);

    // each B answers the oldest record sent, whose tag the tracker returns
    answer_in_order = !answer || (answer_count != send_count &&
        b_tag_job == answer_count[JOB_W-1:0] && job_retire == b_tag_job);

    // never more than four jobs between take and record issue
    tags_bounded = jobs_count <= JOB_COUNT_W'(JOBS) &&
        INDEX_BITS'(take_count - issue_count) <= INDEX_BITS'(JOBS);
  end

  a_dispatch_in_order :
  assert property (@(posedge clk) !started || dispatch_in_order);
  a_record_in_order :
  assert property (@(posedge clk) !started || record_in_order);
  a_record_own_index :
  assert property (@(posedge clk) !started || record_own_index);
  a_answer_in_order :
  assert property (@(posedge clk) !started || answer_in_order);
  a_tags_bounded :
  assert property (@(posedge clk) !started || tags_bounded);

  // INDUCTION AIDS
  always_comb begin
    if (started) begin
      // dispatch and results follow the takes
      assert (job_dispatch == JOB_W'(dispatch_count + INDEX_BITS'(dispatch_valid)));
      assert (jobs_undispatched == JOB_COUNT_W'(take_count - dispatch_count) -
          JOB_COUNT_W'(dispatch_valid));
      assert (INDEX_BITS'(take_count - dispatch_count) <= INDEX_BITS'(take_count - issue_count));
      assert (INDEX_BITS'(dispatch_count - done_count) <= INDEX_BITS'(take_count - issue_count));
      assert (INDEX_BITS'(done_count - issue_count) <= INDEX_BITS'(take_count - issue_count));
      if (dispatch_valid) assert (dispatch_count != take_count);
      if (dispatch_valid) assert (dispatch_job == JOB_W'(dispatch_count));

      // records issued and not answered: one on AW or W, the rest waiting for B
      assert (records_unanswered == RECORD_COUNT_W'(issue_count - answer_count));
      assert (tracked_count == RECORD_COUNT_W'(issue_count - answer_count));
      assert (INDEX_BITS'(issue_count - answer_count) <= INDEX_BITS'(RECORDS_OPEN));
      assert (INDEX_BITS'(issue_count - send_count) == INDEX_BITS'(aw_valid || w_valid));
      assert (!(aw_valid && w_valid));
      assert (INDEX_BITS'(send_count - answer_count) <= INDEX_BITS'(issue_count - answer_count));
      assert (tracker_write == 2'(tracker_read + 2'(tracked_count)));
      if (tracker_push_ready) assert (tracked_count != RECORD_COUNT_W'(RECORDS_OPEN));
      assert (tracker_pop_valid == (tracked_count != '0));
      for (int record = 0; record < RECORDS_OPEN; record++) begin
        if (INDEX_BITS'(record) < INDEX_BITS'(issue_count - answer_count)) begin
          assert (record_tag_t'(tracker_entries[2'(tracker_read + 2'(record))]).job ==
              JOB_W'(answer_count + INDEX_BITS'(record)));
        end
      end
      if (aw_valid) assert (w_index == issued_desc);

      for (int entry = 0; entry < JOBS; entry++) begin
        if (entry_offset[entry] < jobs_count) begin
          assert (job_params[entry].job == job_t'(entry));
          assert (job_record[entry].index == entry_desc[entry]);
          assert (entry_dispatched[entry] ==
              (INDEX_BITS'(entry_offset[entry]) < INDEX_BITS'(dispatch_count - issue_count)));
          assert (entry_done[entry] ==
              (INDEX_BITS'(entry_offset[entry]) < INDEX_BITS'(done_count - issue_count)));
        end
      end
    end
  end
`endif

endmodule

bind shr_topp_frontend shr_topp_frontend_jobs_formal u_jobs_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .take              (take),
    .take_index        (take_desc.index),
    .job_alloc         (job_alloc),
    .job_dispatch      (job_dispatch),
    .record_issue      (record_issue),
    .job_write         (job_write),
    .job_retire        (u_pointers.job_retire),
    .jobs_count        (jobs_count),
    .jobs_undispatched (jobs_undispatched),
    .jobs_unwritten    (jobs_unwritten),
    .records_unanswered(records_unanswered),
    .tracked_count     (u_write.u_tracker.count),
    .job_done          (job_done),
    .job_params        (job_params),
    .job_record        (job_record),
    .dispatch_valid    (fe_reader_job_valid),
    .dispatch_ready    (reader_fe_job_ready),
    .dispatch_job      (fe_reader_job.job),
    .result_valid      (select_fe_result_valid),
    .result_job        (select_fe_result.job),
    .aw_valid          (m_axi_awvalid),
    .w_valid           (m_axi_wvalid),
    .w_ready           (m_axi_wready),
    .w_index           (m_axi_wdata[63:48]),
    .b_valid           (m_axi_bvalid),
    .b_ready           (m_axi_bready),
    .b_tag_job         (record_b_tag.job),
    .tracker_entries   (u_write.u_tracker.entries),
    .tracker_read      (u_write.u_tracker.read_pointer),
    .tracker_write     (u_write.u_tracker.write_pointer),
    .tracker_push_ready(u_write.u_tracker.push_ready),
    .tracker_pop_valid (u_write.u_tracker.pop_valid)
);
