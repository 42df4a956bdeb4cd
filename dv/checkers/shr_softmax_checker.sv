// Assertions on the softmax unit's handshakes, queues and pipeline alignment.
module shr_softmax_checker
  import shr_pkg::*;
#(
    localparam int unsigned BUFFERS = 2,
    localparam int unsigned QUEUE_DEPTH = 8,
    localparam int unsigned HEAD_W = $clog2(HEADS)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               mul_softmax_logit_valid,
    input logic                               softmax_mul_logit_ready,
    input logit_t                             mul_softmax_logit,
    input logic                               softmax_mul_prob_valid,
    input logic                               mul_softmax_prob_ready,
    input prob_page_t                         softmax_mul_prob,
    input logic                               softmax_output_sums_valid,
    input logic                               output_softmax_sums_ready,
    input sums_t                              softmax_output_sums,
    input logic       [                  1:0] closed_count,
    input logic       [$clog2(QUEUE_DEPTH):0] page_queue_count,
    input logic                               page_queue_push,
    input logic                               page_queue_pop,
    input logic       [$clog2(QUEUE_DEPTH):0] sum_queue_count,
    input logic                               sum_queue_push,
    input logic                               sum_queue_pop,
    input logic       [            HEADS-1:0] scale_valid,
    input logic                               scale_info_valid,
    input logic       [            HEADS-1:0] lane_exp_valid,
    input logic                               lane_info_valid,
    input logic                               sum_issue,
    input logic       [           HEAD_W-1:0] sum_head,
    input logic                               sum_result_valid,
    input logic                               sum_result_expected,
    input logic                               sum_rescaling,
    input logic                               stage_move,
    input logic                               out_full,
    input logic                               out_summed,
    input logic                               prob_withdraw,
    input logic                               exp_buffer_release,
    input logic                               sum_start,
    input job_t                               sum_head_job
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

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  // The logit ready rises on the first edge after reset.
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled <= 1'b0;
    else settled <= 1'b1;
  end

  // HANDSHAKES
  logit_ready_low_only_when_buffers_full :
  assert property (settled && !softmax_mul_logit_ready |-> closed_count == 2'(BUFFERS));

  logit_ready_high_when_room :
  assert property (settled && closed_count < 2'(BUFFERS) |-> softmax_mul_logit_ready);

  prob_held_until_taken :
  assert property (softmax_mul_prob_valid && !mul_softmax_prob_ready && !prob_withdraw |=>
      softmax_mul_prob_valid && $stable(
      softmax_mul_prob
  ));

  prob_withdrawn_only_after_sums :
  assert property (prob_withdraw |-> softmax_mul_prob_valid && out_summed);

  sums_held_until_taken :
  assert property (softmax_output_sums_valid && !output_softmax_sums_ready |=>
      softmax_output_sums_valid && $stable(
      softmax_output_sums
  ));

  prob_known :
  assert property (softmax_mul_prob_valid |-> !$isunknown(softmax_mul_prob));

  sums_known :
  assert property (softmax_output_sums_valid |-> !$isunknown(softmax_output_sums));

  logit_known :
  assert property (mul_softmax_logit_valid |-> !$isunknown(
      {mul_softmax_logit.end_marker, mul_softmax_logit.job}
  ));

  // QUEUES AND CREDIT
  closed_count_in_range :
  assert property (closed_count <= 2'(BUFFERS));

  buffer_released_only_when_closed :
  assert property (exp_buffer_release |-> closed_count != '0);

  page_queue_no_overflow :
  assert property (page_queue_push |-> page_queue_count < QUEUE_DEPTH);

  page_queue_no_underflow :
  assert property (page_queue_pop |-> page_queue_count != '0);

  sum_queue_no_overflow :
  assert property (sum_queue_push && !sum_queue_pop |-> sum_queue_count < QUEUE_DEPTH);

  sum_queue_no_underflow :
  assert property (sum_queue_pop |-> sum_queue_count != '0);

  // PIPELINE ALIGNMENT
  scale_results_have_tokens :
  assert property (scale_valid != '0 |-> scale_info_valid);

  exp2_results_have_tokens :
  assert property (lane_exp_valid != '0 |-> lane_info_valid);

  sum_results_have_heads :
  assert property (sum_result_valid == sum_result_expected);

  // RUNNING SUMS
  // A head's sum gets a new term only after its previous add has come back.
  sum_loop_closes_next :
  assert property (sum_issue |=> !(sum_issue && sum_head == $past(sum_head)));

  sum_loop_closes_after_two :
  assert property (sum_issue |-> ##2 !(sum_issue && sum_head == $past(sum_head, 2)));

  rescale_not_during_add :
  assert property (sum_rescaling |-> !sum_result_valid);

  // OUTPUT REGISTER
  move_only_into_empty_output :
  assert property (stage_move |-> !out_full);

  sums_read_the_offered_job :
  assert property (sum_start |-> softmax_mul_prob.job == sum_head_job);

  // COVERAGE
  cover_input_stall :
  cover property (mul_softmax_logit_valid && !softmax_mul_logit_ready);

  cover_withdraw :
  cover property (prob_withdraw);

endmodule

bind shr_softmax shr_softmax_checker u_softmax_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .mul_softmax_logit_valid  (mul_softmax_logit_valid),
    .softmax_mul_logit_ready  (softmax_mul_logit_ready),
    .mul_softmax_logit        (mul_softmax_logit),
    .softmax_mul_prob_valid   (softmax_mul_prob_valid),
    .mul_softmax_prob_ready   (mul_softmax_prob_ready),
    .softmax_mul_prob         (softmax_mul_prob),
    .softmax_output_sums_valid(softmax_output_sums_valid),
    .output_softmax_sums_ready(output_softmax_sums_ready),
    .softmax_output_sums      (softmax_output_sums),
    .closed_count             (closed_count),
    .page_queue_count         (page_queue_count),
    .page_queue_push          (page_queue_push),
    .page_queue_pop           (page_queue_pop),
    .sum_queue_count          (sum_queue_count),
    .sum_queue_push           (sum_queue_push),
    .sum_queue_pop            (sum_queue_pop),
    .scale_valid              (scale_valid),
    .scale_info_valid         (token_valid[MUL_LATENCY]),
    .lane_exp_valid           (lane_exp_valid),
    .lane_info_valid          (lane_pipe_valid[PROB_LATENCY]),
    .sum_issue                (sum_issue),
    .sum_head                 (sum_head),
    .sum_result_valid         (sum_result_valid),
    .sum_result_expected      (sum_pending[ADD_LATENCY]),
    .sum_rescaling            (sum_state == SUM_RESCALE),
    .stage_move               (stage_move),
    .out_full                 (out_full),
    .out_summed               (out_summed),
    .prob_withdraw            (prob_withdraw),
    .exp_buffer_release       (exp_buffer_release),
    .sum_start                (sum_start),
    .sum_head_job             (sum_queue_head.job)
);
