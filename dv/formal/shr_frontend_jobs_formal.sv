// Formal properties of the front end's job table, bound into the front end with free ports.
module shr_frontend_jobs_formal
  import shr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             take,
    input logic             take_runs,
    input job_t             job_alloc,
    input logic             record_issue,
    input job_t             job_write,
    input job_t             job_retire,
    input logic  [     2:0] jobs_count,
    input logic  [     2:0] jobs_unwritten,
    input logic  [JOBS-1:0] job_runs,
    input logic  [JOBS-1:0] job_done,
    input logic             wr_valid,
    input logic             wr_ready,
    input logic             b_valid,
    input logic             walker_done_valid,
    input done_t            walker_done,
    input logic             output_done_valid,
    input done_t            output_done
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

  // ENTRY MODEL
  // Every take is numbered, and records must be issued and answered in that order.
  entry_e [JOBS-1:0] entry_state;
  logic [JOBS-1:0] entry_runs;
  logic [JOBS-1:0] entry_done;
  logic [JOBS-1:0][INDEX_BITS-1:0] entry_index;
  logic [INDEX_BITS-1:0] take_count;
  logic [INDEX_BITS-1:0] issue_count;
  logic [INDEX_BITS-1:0] answer_count;
  logic [2:0] writes_unanswered;
  logic wr_take;
  job_t answer_job;

  assign wr_take = wr_valid && wr_ready;

  // ENVIRONMENT
  // Done reports come once, for taken jobs that passed validation, whether dispatched or not,
  // and a B answers a record beat already sent.
  always_comb begin
    if (walker_done_valid) begin
      assume (entry_state[walker_done.job] == ENTRY_TAKEN && entry_runs[walker_done.job]);
      assume (!entry_done[walker_done.job]);
    end
    if (output_done_valid) begin
      assume (entry_state[output_done.job] == ENTRY_TAKEN && entry_runs[output_done.job]);
      assume (!entry_done[output_done.job]);
    end
    if (walker_done_valid && output_done_valid) assume (walker_done.job != output_done.job);
    if (b_valid) assume (writes_unanswered != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_state <= {JOBS{ENTRY_FREE}};
      entry_done <= '0;
      take_count <= '0;
      issue_count <= '0;
      answer_count <= '0;
      writes_unanswered <= '0;
    end else begin
      writes_unanswered <= writes_unanswered + 3'(wr_take) - 3'(b_valid);
      if (take) begin
        entry_state[job_alloc] <= ENTRY_TAKEN;
        entry_runs[job_alloc] <= take_runs;
        entry_done[job_alloc] <= !take_runs;
        entry_index[job_alloc] <= take_count;
        take_count <= take_count + 1'b1;
      end
      if (walker_done_valid) entry_done[walker_done.job] <= 1'b1;
      if (output_done_valid) entry_done[output_done.job] <= 1'b1;
      if (record_issue) begin
        entry_state[job_write] <= ENTRY_ISSUED;
        issue_count <= issue_count + 1'b1;
      end
      if (b_valid) begin
        entry_state[answer_job] <= ENTRY_FREE;
        answer_count <= answer_count + 1'b1;
      end
    end
  end

  // The oldest issued record is answered first.
  always_comb begin
    answer_job = '0;
    for (int entry = 0; entry < JOBS; entry++) begin
      if (entry_state[entry] == ENTRY_ISSUED && entry_index[entry] == answer_count) begin
        answer_job = job_t'(entry);
      end
    end
  end

  // Position of each tag behind the retirement pointer
  logic [JOBS-1:0][2:0] entry_offset;
  always_comb begin
    for (int entry = 0; entry < JOBS; entry++) begin
      entry_offset[entry] = {1'b0, job_t'(job_t'(entry) - job_retire)};
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // no entry is taken again before its record is answered
      if (take) assert (entry_state[job_alloc] == ENTRY_FREE);

      // records are issued in take order, each once, only for finished jobs
      if (record_issue) begin
        assert (entry_state[job_write] == ENTRY_TAKEN);
        assert (entry_done[job_write]);
        assert (entry_index[job_write] == issue_count);
      end

      // the pointers and counts of the table agree with the model
      assert (job_alloc == take_count[JOB_W-1:0]);
      assert (job_write == issue_count[JOB_W-1:0]);
      assert (job_retire == answer_count[JOB_W-1:0]);
      assert (jobs_count == 3'(take_count - answer_count));
      assert (jobs_unwritten == 3'(take_count - issue_count));
      assert (jobs_count <= 3'(JOBS));
      assert (INDEX_BITS'(take_count - answer_count) <= INDEX_BITS'(JOBS));
      assert (INDEX_BITS'(issue_count - answer_count) <= INDEX_BITS'(take_count - answer_count));
      assert (writes_unanswered <= 3'(JOBS));
      assert (writes_unanswered + 3'(wr_valid) == 3'(issue_count - answer_count));
      for (int entry = 0; entry < JOBS; entry++) begin
        if (entry_offset[entry] < 3'(issue_count - answer_count)) begin
          assert (entry_state[entry] == ENTRY_ISSUED);
        end else if (entry_offset[entry] < jobs_count) begin
          assert (entry_state[entry] == ENTRY_TAKEN);
        end else begin
          assert (entry_state[entry] == ENTRY_FREE);
        end
        if (entry_offset[entry] < jobs_count) begin
          assert (entry_index[entry] == answer_count + INDEX_BITS'(entry_offset[entry]));
          assert (job_runs[entry] == entry_runs[entry]);
          assert (job_done[entry] == entry_done[entry]);
        end
      end

      // a B response retires the oldest issued record
      if (b_valid) assert (entry_state[answer_job] == ENTRY_ISSUED);

    end
  end
`endif

endmodule

bind shr_frontend shr_frontend_jobs_formal u_jobs_formal (
    .clk              (clk),
    .rst_n            (rst_n),
    .take             (take),
    .take_runs        (take_desc.status == STATUS_OK),
    .job_alloc        (job_alloc),
    .record_issue     (record_issue),
    .job_write        (job_write),
    .job_retire       (job_retire),
    .jobs_count       (jobs_count),
    .jobs_unwritten   (jobs_unwritten),
    .job_runs         (job_runs),
    .job_done         (job_done),
    .wr_valid         (fe_axi_wr_valid),
    .wr_ready         (axi_fe_wr_ready),
    .b_valid          (axi_fe_b_valid),
    .walker_done_valid(walker_fe_done_valid),
    .walker_done      (walker_fe_done),
    .output_done_valid(output_fe_done_valid),
    .output_done      (output_fe_done)
);
