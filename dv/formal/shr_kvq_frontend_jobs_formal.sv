// Formal properties of the quantizer front end's job table, bound into the front end with free ports.
module shr_kvq_frontend_jobs_formal
  import shr_kvq_pkg::*;
  import shr_kvq_frontend_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          take,
    input ring_index_t                   take_index,
    input job_t                          job_alloc,
    input job_t                          job_dispatch,
    input logic                          record_issue,
    input job_t                          job_write,
    input job_t                          job_retire,
    input logic        [JOB_COUNT_W-1:0] jobs_count,
    input logic        [JOB_COUNT_W-1:0] jobs_undispatched,
    input logic        [JOB_COUNT_W-1:0] jobs_unwritten,
    input logic        [       JOBS-1:0] job_done,
    input kvq_job_t    [       JOBS-1:0] job_params,
    input job_record_t [       JOBS-1:0] job_record,
    input logic                          dispatch_valid,
    input logic                          dispatch_ready,
    input job_t                          dispatch_job,
    input logic                          done_valid,
    input job_t                          done_job,
    input logic                          comp_valid,
    input logic                          comp_ready,
    input ring_index_t                   comp_index,
    input logic                          b_valid
);

  localparam int unsigned INDEX_BITS = JOB_W + 2;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_TAKEN,
    ENTRY_ISSUED
  } entry_e;

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // JOB MODEL
  // Every take is numbered. Jobs must be dispatched, reported done by the writer, issued as
  // records and answered in that order.
  entry_e [JOBS-1:0] entry_state;
  logic [JOBS-1:0] entry_dispatched;
  logic [JOBS-1:0] entry_done;
  logic [JOBS-1:0][INDEX_BITS-1:0] entry_index;
  ring_index_t [JOBS-1:0] entry_desc;
  logic [INDEX_BITS-1:0] take_count;
  logic [INDEX_BITS-1:0] dispatch_count;
  logic [INDEX_BITS-1:0] done_count;
  logic [INDEX_BITS-1:0] issue_count;
  logic [INDEX_BITS-1:0] send_count;
  logic [INDEX_BITS-1:0] answer_count;
  logic dispatch_take;
  logic comp_take;
  job_t send_job;
  job_t answer_job;

  assign dispatch_take = dispatch_valid && dispatch_ready;
  assign comp_take = comp_valid && comp_ready;

  // ENVIRONMENT
  // The writer reports each dispatched job done once, in dispatch order, and a B answers a
  // record beat already sent.
  always_comb begin
    if (done_valid) begin
      assume (entry_state[done_job] == ENTRY_TAKEN && entry_dispatched[done_job]);
      assume (!entry_done[done_job]);
      assume (entry_index[done_job] == done_count);
    end
    if (b_valid) assume (answer_count != send_count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state <= {JOBS{ENTRY_FREE}};
      entry_dispatched <= '0;
      entry_done <= '0;
      take_count <= '0;
      dispatch_count <= '0;
      done_count <= '0;
      issue_count <= '0;
      send_count <= '0;
      answer_count <= '0;
    end else begin
      if (take) begin
        entry_state[job_alloc] <= ENTRY_TAKEN;
        entry_dispatched[job_alloc] <= 1'b0;
        entry_done[job_alloc] <= 1'b0;
        entry_index[job_alloc] <= take_count;
        entry_desc[job_alloc] <= take_index;
        take_count <= take_count + 1'b1;
      end
      if (dispatch_take) begin
        entry_dispatched[dispatch_job] <= 1'b1;
        dispatch_count <= dispatch_count + 1'b1;
      end
      if (done_valid) begin
        entry_done[done_job] <= 1'b1;
        done_count <= done_count + 1'b1;
      end
      if (record_issue) begin
        entry_state[job_write] <= ENTRY_ISSUED;
        issue_count <= issue_count + 1'b1;
      end
      if (comp_take) send_count <= send_count + 1'b1;
      if (b_valid) begin
        entry_state[answer_job] <= ENTRY_FREE;
        answer_count <= answer_count + 1'b1;
      end
    end
  end

  // Records in flight belong to the oldest issued entries.
  always_comb begin
    send_job   = '0;
    answer_job = '0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (entry_state[entry] == ENTRY_ISSUED && entry_index[entry] == send_count) begin
        send_job = job_t'(entry);
      end
      if (entry_state[entry] == ENTRY_ISSUED && entry_index[entry] == answer_count) begin
        answer_job = job_t'(entry);
      end
    end
  end

  // Position of each tag behind the retirement pointer
  logic [JOBS-1:0][JOB_COUNT_W-1:0] entry_offset;
  always_comb begin
    for (int entry = 0; entry < JOBS; entry++) begin
      entry_offset[entry] = {1'b0, job_t'(job_t'(entry) - job_retire)};
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // a tag is taken only when free
      if (take) assert (entry_state[job_alloc] == ENTRY_FREE);

      // jobs are dispatched in take order, each once
      if (dispatch_take) begin
        assert (entry_state[dispatch_job] == ENTRY_TAKEN);
        assert (!entry_dispatched[dispatch_job]);
        assert (entry_index[dispatch_job] == dispatch_count);
      end

      // records are issued in take order, each once, for jobs the writer reported done
      if (record_issue) begin
        assert (entry_state[job_write] == ENTRY_TAKEN);
        assert (entry_done[job_write]);
        assert (entry_index[job_write] == issue_count);
      end

      // every record sent carries the descriptor index of its own job
      if (comp_valid) begin
        assert (send_count != issue_count);
        assert (comp_index == entry_desc[send_job]);
      end

      // the pointers and counts of the table agree with the model
      assert (job_alloc == take_count[JOB_W-1:0]);
      assert (job_dispatch == JOB_W'(dispatch_count + INDEX_BITS'(dispatch_valid)));
      assert (job_write == issue_count[JOB_W-1:0]);
      assert (job_retire == answer_count[JOB_W-1:0]);
      assert (jobs_count == JOB_COUNT_W'(take_count - answer_count));
      assert (jobs_unwritten == JOB_COUNT_W'(take_count - issue_count));
      assert (jobs_undispatched == JOB_COUNT_W'(take_count - dispatch_count) -
          JOB_COUNT_W'(dispatch_valid));
      assert (jobs_count <= JOB_COUNT_W'(JOBS));
      assert (INDEX_BITS'(take_count - answer_count) <= INDEX_BITS'(JOBS));
      assert (INDEX_BITS'(take_count - dispatch_count) <= INDEX_BITS'(take_count - answer_count));
      assert (INDEX_BITS'(dispatch_count - done_count) <= INDEX_BITS'(take_count - answer_count));
      assert (INDEX_BITS'(done_count - answer_count) <= INDEX_BITS'(take_count - answer_count));
      assert (INDEX_BITS'(issue_count - answer_count) <= INDEX_BITS'(done_count - answer_count));
      assert (INDEX_BITS'(send_count - answer_count) <= INDEX_BITS'(issue_count - answer_count));
      assert (INDEX_BITS'(issue_count - send_count) == INDEX_BITS'(comp_valid));
      if (dispatch_valid) assert (dispatch_count != take_count);
      if (dispatch_valid) assert (dispatch_job == JOB_W'(dispatch_count));
      for (int entry = 0; entry < JOBS; entry++) begin
        if (entry_offset[entry] < JOB_COUNT_W'(issue_count - answer_count)) begin
          assert (entry_state[entry] == ENTRY_ISSUED);
        end else if (entry_offset[entry] < jobs_count) begin
          assert (entry_state[entry] == ENTRY_TAKEN);
        end else begin
          assert (entry_state[entry] == ENTRY_FREE);
        end
        if (entry_offset[entry] < jobs_count) begin
          assert (entry_index[entry] == answer_count + INDEX_BITS'(entry_offset[entry]));
          assert (job_done[entry] == entry_done[entry]);
          assert (job_params[entry].job == job_t'(entry));
          assert (job_record[entry].index == entry_desc[entry]);
          assert (entry_dispatched[entry] ==
              (INDEX_BITS'(entry_offset[entry]) < INDEX_BITS'(dispatch_count - answer_count)));
          assert (entry_done[entry] ==
              (INDEX_BITS'(entry_offset[entry]) < INDEX_BITS'(done_count - answer_count)));
        end
      end

      // a B response retires the oldest record sent
      if (b_valid) assert (entry_state[answer_job] == ENTRY_ISSUED);
    end
  end
`endif

endmodule

bind shr_kvq_frontend shr_kvq_frontend_jobs_formal u_jobs_formal (
    .clk              (clk),
    .rst_n            (rst_n),
    .take             (take),
    .take_index       (take_desc.index),
    .job_alloc        (job_alloc),
    .job_dispatch     (job_dispatch),
    .record_issue     (record_issue),
    .job_write        (job_write),
    .job_retire       (job_retire),
    .jobs_count       (jobs_count),
    .jobs_undispatched(jobs_undispatched),
    .jobs_unwritten   (jobs_unwritten),
    .job_done         (job_done),
    .job_params       (job_params),
    .job_record       (job_record),
    .dispatch_valid   (fe_reader_job_valid),
    .dispatch_ready   (reader_fe_job_ready),
    .dispatch_job     (fe_reader_job.job),
    .done_valid       (writer_fe_done_valid),
    .done_job         (writer_fe_done.job),
    .comp_valid       (fe_writer_comp_valid),
    .comp_ready       (writer_fe_comp_ready),
    .comp_index       (fe_writer_comp.data[63:48]),
    .b_valid          (writer_fe_comp_b_valid)
);
