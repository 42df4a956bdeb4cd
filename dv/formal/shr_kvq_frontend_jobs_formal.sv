// Formal properties of the quantizer front end's job table, bound into the front end with free ports.
module shr_kvq_frontend_jobs_formal
  import shr_kvq_pkg::*;
  import shr_kvq_frontend_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             take,
    input ring_index_t                      take_index,
    input job_t                             job_alloc,
    input job_t                             job_dispatch,
    input logic                             record_issue,
    input job_t                             job_write,
    input job_t                             job_retire,
    input logic        [   JOB_COUNT_W-1:0] jobs_count,
    input logic        [   JOB_COUNT_W-1:0] jobs_undispatched,
    input logic        [   JOB_COUNT_W-1:0] jobs_unwritten,
    input logic        [RECORD_COUNT_W-1:0] records_unanswered,
    input logic        [          JOBS-1:0] job_done,
    input kvq_job_t    [          JOBS-1:0] job_params,
    input job_record_t [          JOBS-1:0] job_record,
    input logic                             dispatch_valid,
    input logic                             dispatch_ready,
    input job_t                             dispatch_job,
    input logic                             done_valid,
    input job_t                             done_job,
    input logic                             comp_valid,
    input logic                             comp_ready,
    input ring_index_t                      comp_index,
    input job_t                             comp_tag_job,
    input logic                             b_valid,
    input comp_tag_t                        b_tag
);

  localparam int unsigned INDEX_BITS = JOB_W + 2;

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // JOB MODEL
  // A tag is free again once its record is issued. Jobs are also dispatched and reported done
  // by the writer in take order.
  logic [JOBS-1:0] entry_taken;
  logic [JOBS-1:0] entry_done;
  logic [JOBS-1:0][INDEX_BITS-1:0] entry_index;
  logic [JOBS-1:0][JOB_COUNT_W-1:0] entry_offset;
  logic [INDEX_BITS-1:0] take_count;
  logic [INDEX_BITS-1:0] issue_count;
  logic [INDEX_BITS-1:0] answer_count;
  logic [INDEX_BITS-1:0] held_base;
  logic [JOBS-1:0] done_set;

  always_comb begin
    done_set = '0;
    if (done_valid) done_set[done_job] = 1'b1;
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
      .answer        (b_valid),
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
  logic comp_take;
  ring_index_t issued_desc;  // descriptor of the record in the record register
  job_t issued_job;
  logic [3:0][JOB_W-1:0] sent_job;  // tags of records sent and not answered, by send order

  assign dispatch_take = dispatch_valid && dispatch_ready;
  assign comp_take = comp_valid && comp_ready;

  // ENVIRONMENT
  // The writer reports each dispatched job done once, in dispatch order, holds one record
  // and three with B outstanding, and returns each record's tag with its B.
  always_comb begin
    if (done_valid) begin
      assume (entry_taken[done_job] && entry_dispatched[done_job]);
      assume (!entry_done[done_job]);
      assume (entry_index[done_job] == done_count);
    end
    if (b_valid) assume (answer_count != send_count);
    if (comp_take) assume (INDEX_BITS'(send_count - answer_count) < INDEX_BITS'(4));
    if (b_valid) assume (b_tag.job == sent_job[answer_count[1:0]]);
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
      if (done_valid) done_count <= done_count + 1'b1;
      if (record_issue) begin
        issued_desc <= entry_desc[job_write];
        issued_job  <= job_write;
      end
      if (comp_take) begin
        sent_job[send_count[1:0]] <= issued_job;
        send_count <= send_count + 1'b1;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // jobs are dispatched in take order, each once
      if (dispatch_take) begin
        assert (entry_taken[dispatch_job]);
        assert (!entry_dispatched[dispatch_job]);
        assert (entry_index[dispatch_job] == dispatch_count);
      end

      // every record sent carries the descriptor index and tag of its own job
      if (comp_valid) begin
        assert (send_count != issue_count);
        assert (comp_index == issued_desc);
        assert (comp_tag_job == issued_job);
        assert (issued_job == send_count[JOB_W-1:0]);
      end

      // dispatch, done reports and records follow the takes
      assert (job_dispatch == JOB_W'(dispatch_count + INDEX_BITS'(dispatch_valid)));
      assert (jobs_undispatched == JOB_COUNT_W'(take_count - dispatch_count) -
          JOB_COUNT_W'(dispatch_valid));
      assert (INDEX_BITS'(take_count - dispatch_count) <= INDEX_BITS'(take_count - issue_count));
      assert (INDEX_BITS'(dispatch_count - done_count) <= INDEX_BITS'(take_count - issue_count));
      assert (INDEX_BITS'(done_count - issue_count) <= INDEX_BITS'(take_count - issue_count));
      if (dispatch_valid) assert (dispatch_count != take_count);
      if (dispatch_valid) assert (dispatch_job == JOB_W'(dispatch_count));

      // records issued and not answered: the record register and the writer's four
      assert (records_unanswered == RECORD_COUNT_W'(issue_count - answer_count));
      assert (INDEX_BITS'(issue_count - answer_count) <= INDEX_BITS'(5));
      assert (INDEX_BITS'(issue_count - send_count) == INDEX_BITS'(comp_valid));
      assert (INDEX_BITS'(send_count - answer_count) <= INDEX_BITS'(4));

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

      // record tags are answered in the order sent, on the answer pointer
      if (b_valid) assert (job_retire == b_tag.job);
      for (int record = 0; record < 4; record++) begin
        if (INDEX_BITS'(record) < INDEX_BITS'(send_count - answer_count)) begin
          assert (sent_job[2'(answer_count + INDEX_BITS'(record))] ==
              JOB_W'(answer_count + INDEX_BITS'(record)));
        end
      end
    end
  end
`endif

endmodule

bind shr_kvq_frontend shr_kvq_frontend_jobs_formal u_jobs_formal (
    .clk               (clk),
    .rst_n             (rst_n),
    .take              (take),
    .take_index        (take_desc.index),
    .job_alloc         (job_alloc),
    .job_dispatch      (job_dispatch),
    .record_issue      (record_issue),
    .job_write         (job_write),
    .job_retire        (job_retire),
    .jobs_count        (jobs_count),
    .jobs_undispatched (jobs_undispatched),
    .jobs_unwritten    (jobs_unwritten),
    .records_unanswered(records_unanswered),
    .job_done          (job_done),
    .job_params        (job_params),
    .job_record        (job_record),
    .dispatch_valid    (fe_reader_job_valid),
    .dispatch_ready    (reader_fe_job_ready),
    .dispatch_job      (fe_reader_job.job),
    .done_valid        (writer_fe_done_valid),
    .done_job          (writer_fe_done.job),
    .comp_valid        (fe_writer_comp_valid),
    .comp_ready        (writer_fe_comp_ready),
    .comp_index        (fe_writer_comp.data[63:48]),
    .comp_tag_job      (fe_writer_comp.tag.job),
    .b_valid           (writer_fe_comp_b_valid),
    .b_tag             (writer_fe_comp_b_tag)
);
