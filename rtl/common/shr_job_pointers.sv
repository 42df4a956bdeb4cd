// Job-table tag pointers and counts of a ring front end: take, dispatch, record and answer.
module shr_job_pointers #(
    parameter int unsigned JOBS = 4,
    parameter int unsigned TAG_W = 2,
    parameter int unsigned COUNT_W = $clog2(JOBS + 1),
    parameter int unsigned RECORD_COUNT_W = COUNT_W,
    parameter bit FREE_AT_ISSUE = 1'b0  // a tag frees when its record is issued
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      take,
    input  logic                      dispatch,
    input  logic                      issue,
    input  logic                      answer,
    output logic [         TAG_W-1:0] job_alloc,
    output logic [         TAG_W-1:0] job_dispatch,
    output logic [         TAG_W-1:0] job_write,
    output logic [         TAG_W-1:0] job_retire,
    output logic [       COUNT_W-1:0] jobs_count,         // tags held
    output logic [       COUNT_W-1:0] jobs_undispatched,
    output logic [       COUNT_W-1:0] jobs_unwritten,
    output logic [RECORD_COUNT_W-1:0] records_unanswered
);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_undispatched <= '0;
      jobs_unwritten <= '0;
      records_unanswered <= '0;
      job_alloc <= '0;
      job_dispatch <= '0;
      job_write <= '0;
      job_retire <= '0;
    end else begin
      jobs_undispatched <= jobs_undispatched + COUNT_W'(take) - COUNT_W'(dispatch);
      jobs_unwritten <= jobs_unwritten + COUNT_W'(take) - COUNT_W'(issue);
      records_unanswered <= records_unanswered + RECORD_COUNT_W'(issue) - RECORD_COUNT_W'(answer);

      if (take) job_alloc <= job_alloc + 1'b1;
      if (dispatch) job_dispatch <= job_dispatch + 1'b1;
      if (issue) job_write <= job_write + 1'b1;
      if (answer) job_retire <= job_retire + 1'b1;
    end
  end

  // HELD TAGS
  if (FREE_AT_ISSUE) begin : g_free_at_issue
    assign jobs_count = jobs_unwritten;
  end else begin : g_free_at_answer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) jobs_count <= '0;
      else jobs_count <= jobs_count + COUNT_W'(take) - COUNT_W'(answer);
    end
  end

endmodule
