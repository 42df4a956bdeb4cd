// Assertions on the multiply array's handshakes, reservations and operand isolation.
module shr_mul_array_checker
  import shr_pkg::*;
  import shr_mul_pkg::*;
(
    input logic                                                            clk,
    input logic                                                            rst_n,
    input job_params_t [                     JOBS-1:0]                     fe_all_job_params,
    input logic                                                            axi_mul_beat_valid,
    input logic                                                            mul_axi_beat_ready,
    input stream_t                                                         axi_mul_beat,
    input logic                                                            mul_topk_score_valid,
    input logic                                                            topk_mul_score_ready,
    input score_t                                                          mul_topk_score,
    input logic                                                            mul_softmax_logit_valid,
    input logic                                                            softmax_mul_logit_ready,
    input logit_t                                                          mul_softmax_logit,
    input logic                                                            softmax_mul_prob_valid,
    input logic                                                            mul_softmax_prob_ready,
    input prob_page_t                                                      softmax_mul_prob,
    input logic                                                            mul_output_product_valid,
    input logic                                                            output_mul_product_ready,
    input product_t                                                        mul_output_product,
    input logic                                                            beat_valid_s0,
    input logic                                                            beat_take_s0,
    input stream_t                                                         beat_s0,
    input logic        [                    HEADS-1:0]                     head_load_s0,
    input logic        [  $clog2(SCORE_DEPTH + 1)-1:0]                     score_count_q,
    input logic        [  $clog2(LOGIT_DEPTH + 1)-1:0]                     logit_count_q,
    input logic        [$clog2(PRODUCT_DEPTH + 1)-1:0]                     product_count_q,
    input logic                                                            summary_meta_valid_s3,
    input logic                                                            key_meta_valid_s4,
    input logic        [                    HEADS-1:0][GROUP_CHANNELS-1:0] lane_valid,
    input fp32_t       [                    HEADS-1:0][GROUP_CHANNELS-1:0] lane_product,
    input logic                                                            score_valid,
    input logic        [                    HEADS-1:0]                     score_head_valid,
    input fp32_t       [                    HEADS-1:0]                     score_sum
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

  logic       load_any;
  logic [3:0] head_token;
  logic       head_lane_class;
  logic [2:0] head_heads;

  assign load_any = |head_load_s0;
  assign head_token = {beat_s0.tag.part, beat_s0.beat[2]};
  assign head_lane_class = beat_s0.tag.cls inside {CLASS_SUMMARY, CLASS_KEY, CLASS_VALUE};
  assign head_heads = fe_all_job_params[beat_s0.tag.job].heads;

  // FAILURE COUNT
  int errors = 0;

  function automatic void fail(input string what);
    errors++;
    $error("mul_array: %s", what);
  endfunction

  // RESET
  // Checked from the second edge in reset, as a random start state may hold rst_n low with no edge.
  logic in_reset_q = 1'b0;

  always @(posedge clk) begin
    in_reset_q <= !rst_n;
    if (!rst_n && in_reset_q) begin
      assert (!mul_axi_beat_ready && !mul_topk_score_valid && !mul_softmax_logit_valid &&
              !mul_output_product_valid && !mul_softmax_prob_ready)
      else fail("valid or ready output high in reset");
    end
  end

  // HANDSHAKES
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_mul_beat_valid && !mul_axi_beat_ready |=> axi_mul_beat_valid && $stable(
      axi_mul_beat
  ))
  else fail("stream beat changed before it was taken");

  a_beat_class :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      axi_mul_beat_valid |-> axi_mul_beat.tag.cls inside {CLASS_QUERY, CLASS_SUMMARY, CLASS_KEY,
          CLASS_VALUE, CLASS_END_ATTEND})
  else fail("beat of a class the array does not take");

  a_score_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mul_topk_score_valid && !topk_mul_score_ready |=>
          mul_topk_score_valid && $stable(
      mul_topk_score
  ))
  else fail("score dropped or changed under backpressure");

  a_logit_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mul_softmax_logit_valid && !softmax_mul_logit_ready |=>
          mul_softmax_logit_valid && $stable(
      mul_softmax_logit
  ))
  else fail("logit dropped or changed under backpressure");

  a_product_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mul_output_product_valid && !output_mul_product_ready |=>
          mul_output_product_valid && $stable(
      mul_output_product
  ))
  else fail("product dropped or changed under backpressure");

  a_prob_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      softmax_mul_prob_valid && !mul_softmax_prob_ready |=>
          softmax_mul_prob_valid && $stable(
      softmax_mul_prob
  ))
  else fail("probability page changed before it was taken");

  a_prob_ready_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mul_softmax_prob_ready |-> softmax_mul_prob_valid)
  else fail("probability ready without a page on offer");

  a_prob_ready_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mul_softmax_prob_ready |=> !mul_softmax_prob_ready)
  else fail("probability ready held for two cycles");

  // OPERAND ISOLATION
  a_load_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      load_any |-> beat_valid_s0 && beat_take_s0 && !beat_s0.error && head_lane_class)
  else fail("lane operands loaded without a valid summary, K or V beat");

  a_load_active_head :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      load_any |-> (head_load_s0 >> head_heads) == '0)
  else fail("lane of an inactive head loaded");

  a_load_all_active_heads :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      load_any |-> head_load_s0 == HEADS'((1 << head_heads) - 1))
  else fail("an active head skipped a beat");

  a_masked_no_load :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      beat_valid_s0 && beat_s0.tag.cls inside {CLASS_KEY, CLASS_VALUE} &&
          {1'b0, head_token} >= beat_s0.tag.tokens |-> !load_any)
  else fail("masked token loaded lane operands");

  a_value_with_prob :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      load_any && beat_s0.tag.cls == CLASS_VALUE |-> softmax_mul_prob_valid &&
          softmax_mul_prob.job == beat_s0.tag.job && softmax_mul_prob.page == beat_s0.tag.page)
  else fail("V beat loaded without its page's probabilities");

  a_query_index :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      beat_valid_s0 && beat_s0.tag.cls == CLASS_QUERY && !beat_s0.error |->
          32'(beat_s0.tag.page) < HEADS && 32'(beat_s0.beat) < GROUPS)
  else fail("query beat outside the query registers");

  // RESERVATIONS AND PIPELINES
  a_score_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) 32'(score_count_q) <= SCORE_DEPTH)
  else fail("score queue over-reserved");

  a_logit_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) 32'(logit_count_q) <= LOGIT_DEPTH)
  else fail("logit queue over-reserved");

  a_product_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) 32'(product_count_q) <= PRODUCT_DEPTH)
  else fail("product queue over-reserved");

  a_tree_entry :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !(summary_meta_valid_s3 && key_meta_valid_s4))
  else fail("summary and key beats met at the second tree level");

  // LANE PRODUCTS AND SUMMARY SUMS
  // The pass-1 bound select and the score take their maxima without a flush, which relies
  // on these.
  for (genvar head = 0; head < HEADS; head++) begin : g_score_head
    a_score_sum_flushed :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        score_valid && score_head_valid[head] |->
        score_sum[head][30:23] != '0 || score_sum[head][22:0] == '0)
    else fail("summary sum is subnormal");

    a_score_sum_nan :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
        score_valid && score_head_valid[head] && score_sum[head][30:23] == '1 &&
        score_sum[head][22:0] != '0 |-> score_sum[head] == FP32_QNAN)
    else fail("summary sum NaN is not the canonical one");
  end

  for (genvar head = 0; head < HEADS; head++) begin : g_lane_head
    for (genvar lane = 0; lane < GROUP_CHANNELS; lane++) begin : g_lane
      a_lane_product_flushed :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
          lane_valid[head][lane] |->
          lane_product[head][lane][30:23] != '0 || lane_product[head][lane][22:0] == '0)
      else fail("lane product is subnormal");

      a_lane_product_nan :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
          lane_valid[head][lane] && lane_product[head][lane][30:23] == '1 &&
          lane_product[head][lane][22:0] != '0 |->
          lane_product[head][lane] == FP32_QNAN)
      else fail("lane product NaN is not the canonical one");
    end
  end

endmodule

bind shr_mul_array shr_mul_array_checker u_shr_mul_array_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .fe_all_job_params       (fe_all_job_params),
    .axi_mul_beat_valid      (axi_mul_beat_valid),
    .mul_axi_beat_ready      (mul_axi_beat_ready),
    .axi_mul_beat            (axi_mul_beat),
    .mul_topk_score_valid    (mul_topk_score_valid),
    .topk_mul_score_ready    (topk_mul_score_ready),
    .mul_topk_score          (mul_topk_score),
    .mul_softmax_logit_valid (mul_softmax_logit_valid),
    .softmax_mul_logit_ready (softmax_mul_logit_ready),
    .mul_softmax_logit       (mul_softmax_logit),
    .softmax_mul_prob_valid  (softmax_mul_prob_valid),
    .mul_softmax_prob_ready  (mul_softmax_prob_ready),
    .softmax_mul_prob        (softmax_mul_prob),
    .mul_output_product_valid(mul_output_product_valid),
    .output_mul_product_ready(output_mul_product_ready),
    .mul_output_product      (mul_output_product),
    .beat_valid_s0           (beat_valid_s0),
    .beat_take_s0            (beat_take_s0),
    .beat_s0                 (beat_s0),
    .head_load_s0            (head_load_s0),
    .score_count_q           (score_count_q),
    .logit_count_q           (logit_count_q),
    .product_count_q         (product_count_q),
    .summary_meta_valid_s3   (summary_meta_valid_s3),
    .key_meta_valid_s4       (key_meta_valid_s4),
    .lane_valid              (lane_valid_s3),
    .lane_product            (lane_product_s3),
    .score_valid             (score_valid_q),
    .score_head_valid        (score_head_valid_q),
    .score_sum               (score_sum_q)
);
