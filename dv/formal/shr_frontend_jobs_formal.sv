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

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // JOB MODEL
  // A tag is held until its record is answered. A job that failed validation is done at its
  // take.
  logic [JOBS-1:0] entry_taken;
  logic [JOBS-1:0] entry_done;
  logic [JOBS-1:0][INDEX_BITS-1:0] entry_index;
  logic [JOBS-1:0][2:0] entry_offset;
  logic [INDEX_BITS-1:0] take_count;
  logic [INDEX_BITS-1:0] issue_count;
  logic [INDEX_BITS-1:0] answer_count;
  logic [INDEX_BITS-1:0] held_base;
  logic [JOBS-1:0] done_set;

  always_comb begin
    done_set = '0;
    if (walker_done_valid) done_set[walker_done.job] = 1'b1;
    if (output_done_valid) done_set[output_done.job] = 1'b1;
  end

  shr_jobs_formal_model #(
      .JOBS         (JOBS),
      .TAG_W        (JOB_W),
      .COUNT_W      (3),
      .FREE_AT_ISSUE(1'b0)
  ) u_model (
      .clk           (clk),
      .rst_n         (rst_n),
      .started       (started),
      .take          (take),
      .job_alloc     (job_alloc),
      .take_done     (!take_runs),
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

  logic [JOBS-1:0] entry_runs;
  logic [2:0] writes_unanswered;
  logic wr_take;

  assign wr_take = wr_valid && wr_ready;

  // ENVIRONMENT
  // Done reports come once, for taken jobs that passed validation, whether dispatched or not,
  // and a B answers a record beat already sent.
  always_comb begin
    if (walker_done_valid) begin
      assume (entry_taken[walker_done.job] && entry_runs[walker_done.job]);
      assume (!entry_done[walker_done.job]);
    end
    if (output_done_valid) begin
      assume (entry_taken[output_done.job] && entry_runs[output_done.job]);
      assume (!entry_done[output_done.job]);
    end
    if (walker_done_valid && output_done_valid) assume (walker_done.job != output_done.job);
    if (b_valid) assume (writes_unanswered != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_unanswered <= '0;
    end else begin
      writes_unanswered <= writes_unanswered + 3'(wr_take) - 3'(b_valid);
      if (take) entry_runs[job_alloc] <= take_runs;
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // one record beat in flight per record issued and not answered
      assert (writes_unanswered <= 3'(JOBS));
      assert (writes_unanswered + 3'(wr_valid) == 3'(issue_count - answer_count));
      for (int entry = 0; entry < JOBS; entry++) begin
        if (entry_offset[entry] < jobs_count) assert (job_runs[entry] == entry_runs[entry]);
      end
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
