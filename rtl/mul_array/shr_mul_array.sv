// Shared multiply array: query registers, 128 lanes, adder trees and reductions.
module shr_mul_array
  import shr_pkg::*;
  import shr_mul_pkg::*;
#(
    parameter int unsigned BUILT_HEADS = HEADS  // fewer for layout only
) (
    input logic                   clk,
    input logic                   rst_n,
    input job_params_t [JOBS-1:0] fe_all_job_params,

    // QUERY, SUMMARY, K, V AND END MARKERS
    input  logic    axi_mul_beat_valid,
    output logic    mul_axi_beat_ready,
    input  stream_t axi_mul_beat,

    // PASS-1 SCORES
    output logic   mul_topk_score_valid,
    input  logic   topk_mul_score_ready,
    output score_t mul_topk_score,

    // LOGITS
    output logic   mul_softmax_logit_valid,
    input  logic   softmax_mul_logit_ready,
    output logit_t mul_softmax_logit,

    // PROBABILITIES
    input  logic       softmax_mul_prob_valid,
    output logic       mul_softmax_prob_ready,
    input  prob_page_t softmax_mul_prob,

    // PV PRODUCTS
    output logic     mul_output_product_valid,
    input  logic     output_mul_product_ready,
    output product_t mul_output_product
);

  if (BUILT_HEADS < 1 || BUILT_HEADS > HEADS) begin : g_built_heads_check
    $error("BUILT_HEADS must be 1 to HEADS");
  end

  localparam int unsigned LAST_BEAT = BURST_MAX - 1;
  localparam int unsigned LAST_PART = TOKENS / 2 - 1;
  localparam int unsigned LAST_GROUP = GROUPS - 1;
  localparam int unsigned LAST_TOKEN = TOKENS - 1;
  localparam int unsigned HALF_GROUP = GROUP_CHANNELS / 2;

  localparam int unsigned SCORE_COUNT_W = $clog2(SCORE_DEPTH + 1);
  localparam int unsigned LOGIT_COUNT_W = $clog2(LOGIT_DEPTH + 1);
  localparam int unsigned PRODUCT_COUNT_W = $clog2(PRODUCT_DEPTH + 1);

  // INPUT BUFFER
  logic    beat_valid_s0;
  logic    beat_take_s0;
  stream_t beat_s0;

  shr_mul_skid #(
      .WIDTH($bits(stream_t))
  ) u_input_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (axi_mul_beat_valid),
      .in_ready (mul_axi_beat_ready),
      .in_data  (axi_mul_beat),
      .out_valid(beat_valid_s0),
      .out_ready(beat_take_s0),
      .out_data (beat_s0)
  );

  // BEAT DECODE
  logic   [      2:0] heads_s0;
  count_t             pages_s0;
  logic               is_query_s0;
  logic               is_summary_s0;
  logic               is_key_s0;
  logic               is_value_s0;
  logic               is_end_s0;
  logic   [      3:0] token_s0;
  logic   [      1:0] group_s0;
  logic               masked_s0;
  logic               last_page_s0;
  logic   [HEADS-1:0] head_active_s0;

  assign heads_s0 = fe_all_job_params[beat_s0.tag.job].heads;
  assign pages_s0 = fe_all_job_params[beat_s0.tag.job].pages;
  assign is_query_s0 = beat_s0.tag.cls == CLASS_QUERY;
  assign is_summary_s0 = beat_s0.tag.cls == CLASS_SUMMARY;
  assign is_key_s0 = beat_s0.tag.cls == CLASS_KEY;
  assign is_value_s0 = beat_s0.tag.cls == CLASS_VALUE;
  assign is_end_s0 = beat_s0.tag.cls == CLASS_END_ATTEND;
  assign token_s0 = {beat_s0.tag.part, beat_s0.beat[2]};
  assign group_s0 = beat_s0.beat[1:0];
  assign masked_s0 = {1'b0, token_s0} >= beat_s0.tag.tokens;
  // The job's last page is always selected, so its number marks the last page of pass 2.
  assign last_page_s0 = {1'b0, beat_s0.tag.page} == pages_s0 - count_t'(1);

  for (genvar head = 0; head < HEADS; head++) begin : g_head_active
    assign head_active_s0[head] = heads_s0 > 3'(head);
  end

  // ERROR DROP AND PROBABILITY FLUSH STATE
  logic            dropping_q;
  logic [JOBS-1:0] flush_q;
  logic            drop_s0;
  logic            prob_ready_q;

  assign drop_s0 = !is_end_s0 && (beat_s0.error || dropping_q);

  // RESERVATIONS
  logic [  SCORE_COUNT_W-1:0] score_count_q;
  logic [  LOGIT_COUNT_W-1:0] logit_count_q;
  logic [PRODUCT_COUNT_W-1:0] product_count_q;
  logic                       score_pop;
  logic                       logit_pop;
  logic                       product_pop;
  logic                       score_credit;
  logic                       logit_credit;
  logic                       product_credit;
  logic                       pipes_busy;

  assign score_pop = mul_topk_score_valid && topk_mul_score_ready;
  assign logit_pop = mul_softmax_logit_valid && softmax_mul_logit_ready;
  assign product_pop = mul_output_product_valid && output_mul_product_ready;
  assign score_credit = score_count_q < SCORE_COUNT_W'(SCORE_DEPTH) || score_pop;
  assign logit_credit = logit_count_q < LOGIT_COUNT_W'(LOGIT_DEPTH) || logit_pop;
  assign product_credit = product_count_q < PRODUCT_COUNT_W'(PRODUCT_DEPTH) || product_pop;

  // BEAT ACCEPT
  logic prob_match_s0;
  logic go_s0;
  logic issue_s0;
  logic summary_issue_s0;
  logic key_issue_s0;
  logic value_issue_s0;
  logic end_issue_s0;
  logic query_load_s0;
  logic [HEADS-1:0] head_load_s0;
  logic lane_load_s0;
  logic score_reserve;
  logic logit_reserve;
  logic product_reserve;
  logic prob_take_last;
  logic prob_take_flush;

  assign prob_match_s0 = softmax_mul_prob_valid && !prob_ready_q &&
      softmax_mul_prob.job == beat_s0.tag.job && softmax_mul_prob.page == beat_s0.tag.page;

  // A beat waits only for the space or the probabilities its result needs.
  always_comb begin
    go_s0 = 1'b1;
    if (!drop_s0) begin
      if (is_summary_s0) go_s0 = beat_s0.beat != 3'(LAST_BEAT) || score_credit;
      else if (is_key_s0) go_s0 = group_s0 != 2'(LAST_GROUP) || logit_credit;
      else if (is_value_s0) go_s0 = prob_match_s0 && product_credit;
      else if (is_end_s0) go_s0 = !pipes_busy && score_credit && logit_credit && product_credit;
    end
  end

  assign beat_take_s0 = beat_valid_s0 && go_s0;
  assign issue_s0 = beat_take_s0 && !drop_s0;
  assign query_load_s0 = issue_s0 && is_query_s0;
  assign summary_issue_s0 = issue_s0 && is_summary_s0;
  assign key_issue_s0 = issue_s0 && is_key_s0;
  assign value_issue_s0 = issue_s0 && is_value_s0;
  assign end_issue_s0 = issue_s0 && is_end_s0;

  // Masked K and V beats load no operands, so unwritten rows never reach a lane.
  assign lane_load_s0 = summary_issue_s0 || ((key_issue_s0 || value_issue_s0) && !masked_s0);
  assign head_load_s0 = lane_load_s0 ? head_active_s0 : '0;

  assign score_reserve = (summary_issue_s0 && beat_s0.beat == 3'(LAST_BEAT)) || end_issue_s0;
  assign logit_reserve = (key_issue_s0 && group_s0 == 2'(LAST_GROUP)) || end_issue_s0;
  assign product_reserve = value_issue_s0 || end_issue_s0;

  assign prob_take_last = value_issue_s0 && beat_s0.tag.part == 3'(LAST_PART) &&
      beat_s0.beat == 3'(LAST_BEAT);
  assign prob_take_flush = softmax_mul_prob_valid && !prob_ready_q && flush_q[softmax_mul_prob.job];

  // CONTROL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropping_q <= 1'b0;
      flush_q <= '0;
      prob_ready_q <= 1'b0;
      score_count_q <= '0;
      logit_count_q <= '0;
      product_count_q <= '0;
    end else begin
      if (beat_take_s0 && is_end_s0) dropping_q <= 1'b0;
      else if (beat_take_s0 && beat_s0.error) dropping_q <= 1'b1;

      // A failed job may leave probabilities on offer that no V beat will take.
      for (int job = 0; job < JOBS; job++) begin
        if (beat_take_s0 && beat_s0.tag.job == job_t'(job)) begin
          if (beat_s0.error || (is_end_s0 && beat_s0.status != STATUS_OK)) flush_q[job] <= 1'b1;
          else if (!drop_s0 && !is_end_s0) flush_q[job] <= 1'b0;
        end
      end

      prob_ready_q <= !prob_ready_q && (prob_take_last || prob_take_flush);

      score_count_q <= score_count_q + SCORE_COUNT_W'(score_reserve) - SCORE_COUNT_W'(score_pop);
      logit_count_q <= logit_count_q + LOGIT_COUNT_W'(logit_reserve) - LOGIT_COUNT_W'(logit_pop);
      product_count_q <= product_count_q + PRODUCT_COUNT_W'(product_reserve) -
          PRODUCT_COUNT_W'(product_pop);
    end
  end

  assign mul_softmax_prob_ready = prob_ready_q;

  // QUERY REGISTERS
  bf16_t [HEADS-1:0][GROUPS-1:0][GROUP_CHANNELS-1:0] query_q;

  for (genvar head = 0; head < HEADS; head++) begin : g_query_head
    for (genvar group = 0; group < GROUPS; group++) begin : g_query_group
      always_ff @(posedge clk) begin
        if (query_load_s0 && beat_s0.tag.page == page_t'(head) && group_s0 == 2'(group)) begin
          query_q[head][group] <= beat_s0.data;
        end
      end
    end
  end

  // LANE COEFFICIENTS
  // Lane k of head h multiplies beat element k: a bound of channel 16j + k mod 16 in pass 1,
  // channel 32g + k of K or V in pass 2.
  fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] lane_coeff_s0;

  for (genvar head = 0; head < HEADS; head++) begin : g_coeff_head
    for (genvar lane = 0; lane < GROUP_CHANNELS; lane++) begin : g_coeff_lane
      always_comb begin
        if (is_value_s0) begin
          lane_coeff_s0[head][lane] = softmax_mul_prob.prob[token_s0][head];
        end else if (is_summary_s0) begin
          lane_coeff_s0[head][lane] = {
            query_q[head][beat_s0.beat[2:1]][{beat_s0.beat[0], 4'(lane%HALF_GROUP)}], 16'h0
          };
        end else begin
          lane_coeff_s0[head][lane] = {query_q[head][group_s0][lane], 16'h0};
        end
      end
    end
  end

  // LANES
  logic  [HEADS-1:0][GROUP_CHANNELS-1:0] lane_valid_s3;
  fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] lane_product_s3;

  for (genvar head = 0; head < BUILT_HEADS; head++) begin : g_lane_head
    for (genvar lane = 0; lane < GROUP_CHANNELS; lane++) begin : g_lane
      shr_lane_mul u_lane_mul (
          .clk        (clk),
          .rst_n      (rst_n),
          .in_valid   (head_load_s0[head]),
          .in_stream  (beat_s0.data[16*lane+:16]),
          .in_coeff   (lane_coeff_s0[head][lane]),
          .out_valid  (lane_valid_s3[head][lane]),
          .out_product(lane_product_s3[head][lane])
      );
    end
  end

  // Heads left out of a reduced build give no products, so their results stay zero and
  // their valid bits stay low.
  for (genvar head = BUILT_HEADS; head < HEADS; head++) begin : g_unbuilt_lane_head
    assign lane_valid_s3[head]   = '0;
    assign lane_product_s3[head] = '0;
  end

  // LANE SIDEBAND
  lane_meta_t lane_meta_s0;
  lane_meta_t lane_meta_s3;
  logic       lane_meta_valid_s3;
  logic       lane_busy;

  always_comb begin
    lane_meta_s0 = '0;
    lane_meta_s0.summary = is_summary_s0;
    lane_meta_s0.key = is_key_s0;
    lane_meta_s0.value = is_value_s0;
    lane_meta_s0.tree.summary = is_summary_s0;
    lane_meta_s0.tree.index = is_summary_s0 ? beat_s0.beat : {1'b0, group_s0};
    lane_meta_s0.tree.item.job = beat_s0.tag.job;
    lane_meta_s0.tree.item.page = beat_s0.tag.page;
    lane_meta_s0.tree.item.token = token_s0;
    lane_meta_s0.tree.item.masked = masked_s0;
    lane_meta_s0.tree.item.last_token = token_s0 == 4'(LAST_TOKEN);
    lane_meta_s0.tree.item.last_page = last_page_s0;
    lane_meta_s0.tree.item.last = beat_s0.tag.last;
    lane_meta_s0.header.job = beat_s0.tag.job;
    lane_meta_s0.header.group = group_s0;
    lane_meta_s0.header.skip = masked_s0;
    lane_meta_s0.header.rescale = token_s0 == '0;
    lane_meta_s0.header.shift = token_s0 == '0 ? softmax_mul_prob.shift : '0;
  end

  shr_delay_line #(
      .WIDTH ($bits(lane_meta_t)),
      .STAGES(LANE_STAGES)
  ) u_lane_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (summary_issue_s0 || key_issue_s0 || value_issue_s0),
      .in_data  (lane_meta_s0),
      .out_valid(lane_meta_valid_s3),
      .out_data (lane_meta_s3),
      .busy     (lane_busy)
  );

  // PASS-1 BOUND SELECT
  // Lane products are never subnormal and their only NaN is the canonical one, so fp32_max
  // needs no flush here and a NaN shows in the exponent and top fraction bit alone. The
  // checker asserts both properties of every lane product.
  function automatic fp32_t lane_max(input fp32_t a, input fp32_t b);
    logic a_nan;
    logic b_nan;
    a_nan = a[30:22] == '1;
    b_nan = b[30:22] == '1;
    if (a_nan || b_nan) return FP32_QNAN;
    return shr_fp_pkg::fp32_order_key(a) >= shr_fp_pkg::fp32_order_key(b) ? a : b;
  endfunction

  logic                          summary_s3;
  logic                          key_s3;
  logic                          value_s3;
  logic  [HEADS-1:0][BOUNDS-1:0] bound_load_s3;
  logic  [HEADS-1:0][BOUNDS-1:0] bound_valid_q;
  fp32_t [HEADS-1:0][BOUNDS-1:0] bound_q;

  assign summary_s3 = lane_meta_valid_s3 && lane_meta_s3.summary;
  assign key_s3 = lane_meta_valid_s3 && lane_meta_s3.key;
  assign value_s3 = lane_meta_valid_s3 && lane_meta_s3.value;

  for (genvar head = 0; head < HEADS; head++) begin : g_bound_head
    for (genvar bound = 0; bound < BOUNDS; bound++) begin : g_bound
      assign bound_load_s3[head][bound] = summary_s3 && lane_valid_s3[head][bound] &&
          lane_valid_s3[head][bound+BOUNDS];

      always_ff @(posedge clk) begin
        if (bound_load_s3[head][bound]) begin
          bound_q[head][bound] <=
              lane_max(lane_product_s3[head][bound], lane_product_s3[head][bound+BOUNDS]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bound_valid_q <= '0;
    else bound_valid_q <= bound_load_s3;
  end

  // ADDER TREES
  logic  [HEADS-1:0] tree_valid;
  fp32_t [HEADS-1:0] tree_sum;

  for (genvar head = 0; head < BUILT_HEADS; head++) begin : g_tree
    logic [GROUP_CHANNELS/2-1:0] key_pair_valid;

    for (genvar pair = 0; pair < GROUP_CHANNELS / 2; pair++) begin : g_pair
      assign key_pair_valid[pair] = key_s3 && lane_valid_s3[head][2*pair] &&
          lane_valid_s3[head][2*pair+1];
    end

    shr_mul_head_tree u_head_tree (
        .clk        (clk),
        .rst_n      (rst_n),
        .key_valid  (key_pair_valid),
        .key_product(lane_product_s3[head]),
        .bound_valid(bound_valid_q[head]),
        .bound      (bound_q[head]),
        .sum_valid  (tree_valid[head]),
        .sum        (tree_sum[head])
    );
  end

  for (genvar head = BUILT_HEADS; head < HEADS; head++) begin : g_unbuilt_tree
    assign tree_valid[head] = 1'b0;
    assign tree_sum[head]   = '0;
  end

  // TREE SIDEBAND
  // Keys spend one more add in the tree than summaries, so each takes its own delay to level 2.
  logic       summary_meta_valid_s3;
  tree_meta_t summary_meta_s3;
  logic       summary_busy;
  logic       key_meta_valid_s4;
  tree_meta_t key_meta_s4;
  logic       key_busy;
  logic       tree_meta_valid;
  tree_meta_t tree_meta;
  logic       tree_busy;

  shr_delay_line #(
      .WIDTH ($bits(tree_meta_t)),
      .STAGES(1)
  ) u_summary_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (summary_s3),
      .in_data  (lane_meta_s3.tree),
      .out_valid(summary_meta_valid_s3),
      .out_data (summary_meta_s3),
      .busy     (summary_busy)
  );

  shr_delay_line #(
      .WIDTH ($bits(tree_meta_t)),
      .STAGES(ADD_STAGES)
  ) u_key_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (key_s3),
      .in_data  (lane_meta_s3.tree),
      .out_valid(key_meta_valid_s4),
      .out_data (key_meta_s4),
      .busy     (key_busy)
  );

  shr_delay_line #(
      .WIDTH ($bits(tree_meta_t)),
      .STAGES(ADD_STAGES * (TREE_LEVELS - 1))
  ) u_tree_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (summary_meta_valid_s3 || key_meta_valid_s4),
      .in_data  (key_meta_valid_s4 ? key_meta_s4 : summary_meta_s3),
      .out_valid(tree_meta_valid),
      .out_data (tree_meta),
      .busy     (tree_busy)
  );

  // BEAT AND TOKEN REDUCTIONS
  logic                   logit_done;
  logic       [HEADS-1:0] logit_head_valid;
  fp32_t      [HEADS-1:0] logit_sum;
  logic                   score_done;
  logic       [HEADS-1:0] score_head_valid;
  // One record serves both results, and a score reads only its job, page and last flag.
  /* verilator lint_off UNUSEDSIGNAL */
  item_meta_t             logit_meta;
  item_meta_t             score_meta;
  /* verilator lint_on UNUSEDSIGNAL */
  fp32_t      [HEADS-1:0] score_sum;
  logic                   reduce_busy;

  shr_mul_reduce u_reduce (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (tree_meta_valid),
      .in_head_valid   (tree_valid),
      .in_meta         (tree_meta),
      .in_partial      (tree_sum),
      .logit_valid     (logit_done),
      .logit_head_valid(logit_head_valid),
      .logit_meta      (logit_meta),
      .logit_sum       (logit_sum),
      .score_valid     (score_done),
      .score_head_valid(score_head_valid),
      .score_meta      (score_meta),
      .score_sum       (score_sum),
      .busy            (reduce_busy)
  );

  // SCORE REGISTER
  // The level-c sums leave their adders unregistered, so they wait here a cycle before the
  // maximum over heads.
  logic              score_valid_q;
  logic  [HEADS-1:0] score_head_valid_q;
  fp32_t [HEADS-1:0] score_sum_q;
  job_t              score_job_q;
  page_t             score_page_q;
  logic              score_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) score_valid_q <= 1'b0;
    else score_valid_q <= score_done;
  end

  always_ff @(posedge clk) begin
    if (score_done) begin
      score_head_valid_q <= score_head_valid;
      score_sum_q <= score_sum;
      score_job_q <= score_meta.job;
      score_page_q <= score_meta.page;
      score_last_q <= score_meta.last;
    end
  end

  logic score_item_valid_q;

  assign pipes_busy = lane_busy || summary_busy || key_busy || tree_busy || reduce_busy ||
      (|bound_valid_q) || score_valid_q || score_item_valid_q;

  // SCORE
  // The maximum over heads compares every pair of bounds at once and then selects, and the
  // result is registered before the queue, because two maximum stages in a row, or one with
  // the queue's input select, did not fit in the cycle. Head 0 always takes part, and
  // heads past H do not, which gives the same maximum as repeating head 0 for them. Adder
  // sums, like lane products, are never subnormal and their only NaN is the canonical one,
  // so no flush is needed.
  fp32_t [HEADS-1:0] bound_value;
  logic [HEADS-1:0][31:0] bound_key;
  logic [HEADS-1:0] bound_in;
  logic [HEADS-1:0] bound_wins;
  logic bound_nan;
  fp32_t best_bound;
  score_t score_item;
  score_t end_score;

  always_comb begin
    for (int head = 0; head < HEADS; head++) begin
      bound_value[head] = score_sum_q[head];
      bound_key[head] = shr_fp_pkg::fp32_order_key(bound_value[head]);
      bound_in[head] = head == 0 || score_head_valid_q[head];
    end

    bound_nan = 1'b0;
    for (int head = 0; head < HEADS; head++) begin
      bound_wins[head] = bound_in[head];
      if (bound_in[head] && bound_value[head][30:22] == '1) bound_nan = 1'b1;
      for (int other = 0; other < HEADS; other++) begin
        if (other != head && bound_in[other] && bound_key[head] < bound_key[other]) begin
          bound_wins[head] = 1'b0;
        end
      end
    end

    best_bound = bound_value[0];
    for (int head = HEADS - 1; head >= 0; head--) begin
      if (bound_wins[head]) best_bound = bound_value[head];
    end
  end

  always_comb begin
    score_item = '0;
    score_item.job = score_job_q;
    score_item.page = score_page_q;
    score_item.score = bound_nan ? FP32_QNAN : best_bound;
    score_item.last = score_last_q;

    end_score = '0;
    end_score.job = beat_s0.tag.job;
    end_score.end_marker = 1'b1;
    end_score.status = beat_s0.status;
  end

  score_t score_item_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) score_item_valid_q <= 1'b0;
    else score_item_valid_q <= score_valid_q;
  end

  always_ff @(posedge clk) begin
    if (score_valid_q) score_item_q <= score_item;
  end

  shr_mul_queue #(
      .WIDTH($bits(score_t)),
      .DEPTH(SCORE_DEPTH)
  ) u_score_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(score_item_valid_q || end_issue_s0),
      .push_data (end_issue_s0 ? end_score : score_item_q),
      .out_valid (mul_topk_score_valid),
      .out_ready (topk_mul_score_ready),
      .out_data  (mul_topk_score)
  );

  // LOGIT
  logit_t logit_item;
  logit_t end_logit;

  always_comb begin
    logit_item = '0;
    logit_item.job = logit_meta.job;
    logit_item.page = logit_meta.page;
    logit_item.token = logit_meta.token;
    logit_item.masked = logit_meta.masked;
    logit_item.last_token = logit_meta.last_token;
    logit_item.last_page = logit_meta.last_page;
    for (int head = 0; head < HEADS; head++) begin
      logit_item.logit[head] = logit_head_valid[head] ? logit_sum[head] : '0;
    end

    end_logit = '0;
    end_logit.job = beat_s0.tag.job;
    end_logit.end_marker = 1'b1;
    end_logit.status = beat_s0.status;
  end

  shr_mul_queue #(
      .WIDTH($bits(logit_t)),
      .DEPTH(LOGIT_DEPTH)
  ) u_logit_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(logit_done || end_issue_s0),
      .push_data (end_issue_s0 ? end_logit : logit_item),
      .out_valid (mul_softmax_logit_valid),
      .out_ready (softmax_mul_logit_ready),
      .out_data  (mul_softmax_logit)
  );

  // PRODUCT
  product_t product_item;
  product_t end_product;

  fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] product_lanes;

  for (genvar head = 0; head < HEADS; head++) begin : g_product_head
    for (genvar lane = 0; lane < GROUP_CHANNELS; lane++) begin : g_product_lane
      assign product_lanes[head][lane] = lane_valid_s3[head][lane] ? lane_product_s3[head][lane] : '0;
    end
  end

  // Built by position because the member name product is a keyword to some tools.
  always_comb begin
    product_item = {
      lane_meta_s3.header.job,
      lane_meta_s3.header.group,
      lane_meta_s3.header.skip,
      lane_meta_s3.header.rescale,
      lane_meta_s3.header.shift,
      1'b0,
      STATUS_OK,
      product_lanes
    };

    end_product = '0;
    end_product.job = beat_s0.tag.job;
    end_product.end_marker = 1'b1;
    end_product.status = beat_s0.status;
  end

  shr_mul_queue #(
      .WIDTH($bits(product_t)),
      .DEPTH(PRODUCT_DEPTH)
  ) u_product_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(value_s3 || end_issue_s0),
      .push_data (end_issue_s0 ? end_product : product_item),
      .out_valid (mul_output_product_valid),
      .out_ready (output_mul_product_ready),
      .out_data  (mul_output_product)
  );

endmodule
