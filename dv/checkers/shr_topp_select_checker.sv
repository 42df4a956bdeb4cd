// Assertions on the selector's results, tokens, cuts, multiplier uses and sample-ready events.
module shr_topp_select_checker
  import shr_topp_pkg::*;
#(
    parameter int unsigned RESULT_LATENCY = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fe_units_job_valid,
    input topp_job_t              fe_units_job,
    input logic                   lanes_select_beat_valid,
    input lane_beat_t             lanes_select_beat,
    input logic                   hist_select_total_valid,
    input total_t                 hist_select_total,
    input logic                   select_hist_target_valid,
    input target_t                select_hist_target,
    input logic                   hist_select_nucleus_valid,
    input nucleus_t               hist_select_nucleus,
    input logic                   hist_select_end_valid,
    input job_end_t               hist_select_end,
    input logic                   select_buffer_sample_ready_valid,
    input job_t                   select_buffer_sample_ready_job,
    input logic                   select_stream_cut_valid,
    input job_t                   select_stream_cut_job,
    input logic                   select_fe_result_valid,
    input job_result_t            select_fe_result,
    input logic                   select_fe_idle,
    // internal state
    input logic                   total_pending,
    input logic                   nucleus_pending,
    input logic                   issue_nucleus,
    input logic                   mul_busy,
    input logic                   prefix_busy,
    input logic                   marker_busy,
    input logic                   judge_open,
    input logic                   judge_found,
    input job_t                   judge_found_job,
    input logic                   judge_end,
    input job_t                   judge_end_job,
    input sum_t        [JOBS-1:0] job_remainder
);

  localparam int unsigned DRAW_W = 32;
  localparam int unsigned TOP_P_FRACTION_W = P_W - 1;
  localparam int unsigned WIDE_W = 128;

  typedef logic [WIDE_W-1:0] wide_t;

  function automatic sum_t expected_target(input top_p_t top_p, input sum_t total);
    wide_t product;
    product = wide_t'(top_p) * wide_t'(total) + wide_t'((1 << TOP_P_FRACTION_W) - 1);
    return sum_t'(product >> TOP_P_FRACTION_W);
  endfunction

  function automatic sum_t expected_remainder(input logic [DRAW_W-1:0] draw, input sum_t weight);
    wide_t product;
    product = wide_t'(draw) * wide_t'(weight);
    return sum_t'(product >> DRAW_W);
  endfunction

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

  // RESET
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;
  always @(posedge clk) begin
    if (!rst_n && reset_edges != 0) begin
      assert (!select_hist_target_valid && !select_buffer_sample_ready_valid &&
              !select_stream_cut_valid && !select_fe_result_valid)
      else $error("selector valid output during reset");
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // JOB STATE SEEN AT THE PORTS
  top_p_t [JOBS-1:0] top_p;
  logic [JOBS-1:0][DRAW_W-1:0] draw;
  sum_t [JOBS-1:0] total;
  sum_t [JOBS-1:0] nucleus_weight;
  logic [JOBS-1:0] nucleus_seen;
  logic [JOBS-1:0] released;
  logic [JOBS-1:0] token_seen;
  logic [JOBS-1:0] cut_seen;
  logic target_open;
  logic draw_open;
  logic result_seen;
  job_t result_job_last;

  always_ff @(posedge clk) begin
    if (fe_units_job_valid) begin
      top_p[fe_units_job.job] <= fe_units_job.top_p;
      draw[fe_units_job.job]  <= fe_units_job.draw;
    end
    if (hist_select_total_valid) total[hist_select_total.job] <= hist_select_total.total;
    if (hist_select_nucleus_valid) begin
      nucleus_weight[hist_select_nucleus.job] <= hist_select_nucleus.weight;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nucleus_seen <= '0;
      released <= '0;
      token_seen <= '0;
      cut_seen <= '0;
      target_open <= 1'b0;
      draw_open <= 1'b0;
      result_seen <= 1'b0;
      result_job_last <= '0;
    end else begin
      if (fe_units_job_valid) begin
        nucleus_seen[fe_units_job.job] <= 1'b0;
        released[fe_units_job.job] <= 1'b0;
        token_seen[fe_units_job.job] <= 1'b0;
        cut_seen[fe_units_job.job] <= 1'b0;
      end
      if (hist_select_nucleus_valid) nucleus_seen[hist_select_nucleus.job] <= 1'b1;
      if (select_buffer_sample_ready_valid) released[select_buffer_sample_ready_job] <= 1'b1;
      if (judge_found) token_seen[judge_found_job] <= 1'b1;
      if (select_stream_cut_valid) cut_seen[select_stream_cut_job] <= 1'b1;
      if (hist_select_total_valid) target_open <= 1'b1;
      else if (select_hist_target_valid) target_open <= 1'b0;
      if (hist_select_nucleus_valid) draw_open <= 1'b1;
      else if (select_buffer_sample_ready_valid) draw_open <= 1'b0;
      if (select_fe_result_valid) begin
        result_seen <= 1'b1;
        result_job_last <= select_fe_result.job;
      end
    end
  end

  // RESULTS
  // One result for every end marker, a fixed number of cycles later, so results keep marker
  // order. Tags are given in turn, so consecutive results name consecutive tags.
  result_for_every_marker :
  assert property (hist_select_end_valid |-> ##RESULT_LATENCY
      select_fe_result_valid && select_fe_result.job == $past(
      hist_select_end.job, RESULT_LATENCY
  ));

  marker_behind_every_result :
  assert property (select_fe_result_valid |-> $past(hist_select_end_valid, RESULT_LATENCY));

  results_in_tag_order :
  assert property (select_fe_result_valid && result_seen |->
      select_fe_result.job == result_job_last + 1'b1);

  failed_result_is_empty :
  assert property (select_fe_result_valid && select_fe_result.status != STATUS_OK |->
      select_fe_result.token == '0 && select_fe_result.argmax == '0 &&
      select_fe_result.max == '0 && select_fe_result.count == '0);

  passes_in_range :
  assert property (select_fe_result_valid |-> select_fe_result.passes <= 3'd4);

  // TOKENS AND CUTS
  one_token_per_job :
  assert property (judge_found |-> !token_seen[judge_found_job]);

  one_cut_per_job :
  assert property (select_stream_cut_valid |-> !cut_seen[select_stream_cut_job]);

  cut_follows_judgement :
  assert property (select_stream_cut_valid |-> $past(
      judge_end
  ) && select_stream_cut_job == $past(
      judge_end_job
  ));

  // MULTIPLIER
  // The histogram asks for a target and a nucleus at different times, so the two uses never
  // share the multiplier, and a waiting nucleus is never overwritten.
  uses_never_overlap :
  assert property (!((hist_select_total_valid || target_open) &&
                     (hist_select_nucleus_valid || draw_open)));

  nucleus_not_overwritten :
  assert property (hist_select_nucleus_valid |-> !nucleus_pending || issue_nucleus);

  target_matches :
  assert property (select_hist_target_valid |-> select_hist_target.target == expected_target(
      top_p[select_hist_target.job], total[select_hist_target.job]
  ));

  // SAMPLE READY
  // Sample-ready names a job whose nucleus has come, with r already written.
  sample_ready_after_r :
  assert property (select_buffer_sample_ready_valid |->
      nucleus_seen[select_buffer_sample_ready_job] &&
      job_remainder[select_buffer_sample_ready_job] == expected_remainder(
      draw[select_buffer_sample_ready_job], nucleus_weight[select_buffer_sample_ready_job]
  ));

  // INPUTS
  beats_are_pass_four :
  assert property (lanes_select_beat_valid |->
      !lanes_select_beat.end_marker && lanes_select_beat.pass == PASS_SAMPLE);

  beats_after_release :
  assert property (lanes_select_beat_valid |-> released[lanes_select_beat.job]);

  // IDLE
  idle_holds_nothing :
  assert property (select_fe_idle |-> !total_pending && !nucleus_pending && !mul_busy &&
      !prefix_busy && !marker_busy && !judge_open && !select_fe_result_valid);

  // COVER
  token_found_seen :
  cover property (judge_found);

  end_without_token_seen :
  cover property (judge_end && !judge_found);

  marker_with_judgement_seen :
  cover property (judge_end && hist_select_end_valid);

endmodule

bind shr_topp_select shr_topp_select_checker #(
    .RESULT_LATENCY(MARKER_DELAY + 1)
) u_select_checker (
    .clk                             (clk),
    .rst_n                           (rst_n),
    .fe_units_job_valid              (fe_units_job_valid),
    .fe_units_job                    (fe_units_job),
    .lanes_select_beat_valid         (lanes_select_beat_valid),
    .lanes_select_beat               (lanes_select_beat),
    .hist_select_total_valid         (hist_select_total_valid),
    .hist_select_total               (hist_select_total),
    .select_hist_target_valid        (select_hist_target_valid),
    .select_hist_target              (select_hist_target),
    .hist_select_nucleus_valid       (hist_select_nucleus_valid),
    .hist_select_nucleus             (hist_select_nucleus),
    .hist_select_end_valid           (hist_select_end_valid),
    .hist_select_end                 (hist_select_end),
    .select_buffer_sample_ready_valid(select_buffer_sample_ready_valid),
    .select_buffer_sample_ready_job  (select_buffer_sample_ready_job),
    .select_stream_cut_valid         (select_stream_cut_valid),
    .select_stream_cut_job           (select_stream_cut_job),
    .select_fe_result_valid          (select_fe_result_valid),
    .select_fe_result                (select_fe_result),
    .select_fe_idle                  (select_fe_idle),
    .total_pending                   (total_pending),
    .nucleus_pending                 (nucleus_pending),
    .issue_nucleus                   (issue_nucleus),
    .mul_busy                        (mul_busy),
    .prefix_busy                     (prefix_busy),
    .marker_busy                     (marker_busy),
    .judge_open                      (judge_open),
    .judge_found                     (judge_s2 && end_s2 && !info_s2.fail && found_s2),
    .judge_found_job                 (info_s2.job),
    .judge_end                       (judge_s2 && end_s2),
    .judge_end_job                   (info_s2.job),
    .job_remainder                   (job_remainder)
);
