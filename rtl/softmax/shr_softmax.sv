// Softmax unit: scale and mask, running maximum, exp2, running sums and page probabilities.
module shr_softmax
  import shr_pkg::*;
  import shr_fp_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input job_params_t [JOBS-1:0] fe_all_job_params,

    input  logic   mul_softmax_logit_valid,
    output logic   softmax_mul_logit_ready,
    input  logit_t mul_softmax_logit,

    output logic       softmax_mul_prob_valid,
    input  logic       mul_softmax_prob_ready,
    output prob_page_t softmax_mul_prob,

    output logic  softmax_output_sums_valid,
    input  logic  output_softmax_sums_ready,
    output sums_t softmax_output_sums
);

  localparam int unsigned MUL_LATENCY = FP32_MUL_LATENCY;
  localparam int unsigned ADD_LATENCY = FP32_ADD_LATENCY;
  localparam int unsigned EXP2_LATENCY = 12;
  localparam int unsigned PROB_LATENCY = ADD_LATENCY + 1 + EXP2_LATENCY;  // offset sum registered
  localparam int unsigned TOKEN_W = $clog2(TOKENS);
  localparam int unsigned HEAD_W = $clog2(HEADS);
  localparam int unsigned SLOT_COUNT_W = TOKEN_W + HEAD_W;  // one sum slot per token and head
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFERS + 1);
  localparam int unsigned QUEUE_DEPTH = 8;  // two pages and one end marker per job in flight
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned SHIFT_W = 8;
  localparam fp32_t SCALE_C = 32'h3e02_93ee;  // log2(e) / sqrt(128)
  localparam int SHIFT_SATURATION = 2 ** SHIFT_W - 1;

  // An ordered entry between the stages: one page of logits or one end marker.
  typedef struct packed {
    logic    marker;
    job_t    job;
    status_t status;
    logic    buffer;
  } page_entry_t;

  typedef struct packed {
    logic    marker;
    job_t    job;
    status_t status;
  } sum_entry_t;

  // What a closed logit buffer holds besides the scaled logits
  typedef struct packed {
    job_t                job;
    page_t               page;
    logic [HEADS-1:0]    active;
    logic [TOKENS-1:0]   masked;
    fp_int_t [HEADS-1:0] page_max;
  } page_info_t;

  typedef struct packed {
    job_t               job;
    page_t              page;
    logic [TOKEN_W-1:0] token;
    logic               masked;
    logic               last_token;
    logic               end_marker;
    status_t            status;
    logic [HEADS-1:0]   active;
    logic               buffer;
  } token_info_t;

  // INPUT AND BUFFER CREDIT
  logic                      logit_ready_q;
  logic                      input_accept;
  logic                      input_close;
  logic                      input_buffer;
  logic [BUFFER_COUNT_W-1:0] closed_count;
  logic [BUFFER_COUNT_W-1:0] closed_count_next;
  logic                      exp_buffer_release;
  logic [         HEADS-1:0] input_active;

  // The end marker closes a job, so the last-page flag is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                      input_last_page;
  /* verilator lint_on UNUSEDSIGNAL */

  assign input_last_page = mul_softmax_logit.last_page;
  assign softmax_mul_logit_ready = logit_ready_q;
  assign input_accept = mul_softmax_logit_valid && logit_ready_q;
  assign input_close = input_accept && !mul_softmax_logit.end_marker &&
      mul_softmax_logit.last_token;
  assign closed_count_next = closed_count + BUFFER_COUNT_W'(input_close) -
      BUFFER_COUNT_W'(exp_buffer_release);

  always_comb begin
    for (int head = 0; head < HEADS; head++) begin
      input_active[head] = 3'(head) < fe_all_job_params[mul_softmax_logit.job].heads;
    end
  end

  // The input stalls only while both logit buffers hold a closed page.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logit_ready_q <= 1'b0;
      closed_count  <= '0;
      input_buffer  <= 1'b0;
    end else begin
      if (!logit_ready_q || input_close)
        logit_ready_q <= closed_count_next < BUFFER_COUNT_W'(BUFFERS);
      if (input_close || exp_buffer_release) closed_count <= closed_count_next;
      if (input_close) input_buffer <= !input_buffer;
    end
  end

  // SCALE
  localparam int unsigned SCALE_LATENCY = MUL_LATENCY + 1;  // the product is registered once more

  logic        [SCALE_LATENCY:1] token_valid;
  token_info_t [SCALE_LATENCY:1] token_info;
  logic        [      HEADS-1:0] scale_valid;
  fp32_t       [      HEADS-1:0] scale_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) token_valid <= '0;
    else if (input_accept || token_valid != '0)
      token_valid <= {token_valid[SCALE_LATENCY-1:1], input_accept};
  end

  always_ff @(posedge clk) begin
    if (input_accept) begin
      token_info[1] <= '{
          job: mul_softmax_logit.job,
          page: mul_softmax_logit.page,
          token: mul_softmax_logit.token,
          masked: mul_softmax_logit.masked,
          last_token: mul_softmax_logit.last_token,
          end_marker: mul_softmax_logit.end_marker,
          status: mul_softmax_logit.status,
          active: input_active,
          buffer: input_buffer
      };
    end
    for (int stage = 2; stage <= SCALE_LATENCY; stage++) begin
      if (token_valid[stage-1]) token_info[stage] <= token_info[stage-1];
    end
  end

  // Masked tokens, inactive heads and end markers load no operands.
  logic [HEADS-1:0] scale_load;

  always_comb begin
    for (int head = 0; head < HEADS; head++) begin
      scale_load[head] = input_accept && !mul_softmax_logit.end_marker &&
          !mul_softmax_logit.masked && input_active[head];
    end
  end

  for (genvar head = 0; head < HEADS; head++) begin : g_scale
    // The BF16 result of the shared multiplier is not needed here.
    /* verilator lint_off PINCONNECTEMPTY */
    shr_fp32_mul u_scale (
        .clk             (clk),
        .rst_n           (rst_n),
        .in_valid        (scale_load[head]),
        .in_a            (mul_softmax_logit.logit[head]),
        .in_b            (SCALE_C),
        .out_valid       (scale_valid[head]),
        .out_product     (scale_product[head]),
        .out_product_bf16()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // SCALED PRODUCT
  // The multiplier rounds after its last flop, so the product is registered here before the
  // ceiling and the buffer write.
  logic  [HEADS-1:0] scaled_valid;
  fp32_t [HEADS-1:0] scaled_product;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scaled_valid <= '0;
    else if (scale_valid != '0 || scaled_valid != '0) scaled_valid <= scale_valid;
  end

  always_ff @(posedge clk) begin
    for (int head = 0; head < HEADS; head++) begin
      if (scale_valid[head]) scaled_product[head] <= scale_product[head];
    end
  end

  // LOGIT BUFFERS
  fp32_t [BUFFERS-1:0][TOKENS-1:0][HEADS-1:0] logit_buffer;

  always_ff @(posedge clk) begin
    for (int head = 0; head < HEADS; head++) begin
      if (scaled_valid[head]) begin
        logit_buffer[token_info[SCALE_LATENCY].buffer][token_info[SCALE_LATENCY].token][head] <=
            scaled_product[head];
      end
    end
  end

  // PAGE MAXIMUM
  // The ceiling is taken per token and the maximum over integers, which gives the same
  // clamp(ceil(M)) because both steps are monotonic.
  logic                      close_valid;
  token_info_t               close_info;
  logic        [  HEADS-1:0] close_candidate;
  fp_int_t     [  HEADS-1:0] close_ceiling;
  fp_int_t     [  HEADS-1:0] page_max_run;
  fp_int_t     [  HEADS-1:0] page_max_close;
  logic        [ TOKENS-1:0] masked_run;
  logic        [ TOKENS-1:0] masked_close;
  page_info_t  [BUFFERS-1:0] page_info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) close_valid <= 1'b0;
    else if (token_valid[SCALE_LATENCY] || close_valid) close_valid <= token_valid[SCALE_LATENCY];
  end

  always_ff @(posedge clk) begin
    if (token_valid[SCALE_LATENCY]) begin
      close_info <= token_info[SCALE_LATENCY];
      for (int head = 0; head < HEADS; head++) begin
        close_candidate[head] <= scaled_valid[head] && !fp32_is_nan(scaled_product[head]);
        close_ceiling[head]   <= fp32_ceil_clamp(scaled_product[head]);
      end
    end
  end

  always_comb begin
    for (int head = 0; head < HEADS; head++) begin
      page_max_close[head] = close_candidate[head] && close_ceiling[head] > page_max_run[head] ?
          close_ceiling[head] : page_max_run[head];
    end
    masked_close = masked_run;
    masked_close[close_info.token] = close_info.masked;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_max_run <= {HEADS{INT_MIN}};
    end else if (close_valid) begin
      if (close_info.end_marker || close_info.last_token) page_max_run <= {HEADS{INT_MIN}};
      else page_max_run <= page_max_close;
    end
  end

  always_ff @(posedge clk) begin
    if (close_valid && !close_info.end_marker) masked_run <= masked_close;
    if (close_valid && !close_info.end_marker && close_info.last_token) begin
      page_info[close_info.buffer] <= '{
          job: close_info.job,
          page: close_info.page,
          active: close_info.active,
          masked: masked_close,
          page_max: page_max_close
      };
    end
  end

  // PAGE QUEUE
  page_entry_t             page_queue_entry;
  logic                    page_queue_push;
  logic                    page_queue_valid;
  logic                    page_queue_pop;
  page_entry_t             page_queue_head;

  // Read by the bound checker only. The page queue never holds more than six entries.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    page_queue_ready;
  logic        [QUEUE_W:0] page_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign page_queue_push = close_valid && (close_info.end_marker || close_info.last_token);
  assign page_queue_entry = '{
          marker: close_info.end_marker,
          job: close_info.job,
          status: close_info.status,
          buffer: close_info.buffer
      };

  shr_fifo #(
      .WIDTH($bits(page_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_page_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(page_queue_push),
      .push_ready(page_queue_ready),
      .push_data (page_queue_entry),
      .pop_valid (page_queue_valid),
      .pop_ready (page_queue_pop),
      .pop_data  (page_queue_head),
      .count     (page_queue_count)
  );

  // PROBABILITY ISSUE
  typedef enum logic [1:0] {
    EXP_IDLE,
    EXP_SETUP,
    EXP_ISSUE
  } exp_state_e;

  exp_state_e                            exp_state;
  logic       [TOKEN_W-1:0]              exp_token;
  logic                                  exp_buffer;
  page_info_t                            exp_info;
  fp_int_t    [  HEADS-1:0]              running_max;
  fp32_t      [  HEADS-1:0]              exp_offset;  // -m_new
  logic                                  exp_start;
  logic                                  exp_marker;
  logic                                  exp_issue;
  logic       [  HEADS-1:0]              exp_lane_valid;
  logic                                  sum_queue_ready;
  logic                                  stage_busy;
  fp_int_t    [  HEADS-1:0]              setup_max;
  logic       [  HEADS-1:0][SHIFT_W-1:0] setup_shift;
  fp32_t      [  HEADS-1:0]              setup_offset;

  assign exp_marker = exp_state == EXP_IDLE && page_queue_valid && page_queue_head.marker &&
      sum_queue_ready;
  assign exp_start = exp_state == EXP_IDLE && page_queue_valid && !page_queue_head.marker &&
      !stage_busy && sum_queue_ready;
  assign page_queue_pop = exp_marker || exp_start;
  assign exp_issue = exp_state == EXP_ISSUE;
  assign exp_buffer_release = exp_issue && exp_token == TOKEN_W'(TOKENS - 1);

  always_comb begin
    for (int head = 0; head < HEADS; head++) begin
      fp32_t magnitude;
      logic signed [INT_W:0] difference;
      setup_max[head] = exp_info.page_max[head] > running_max[head] ? exp_info.page_max[head] :
          running_max[head];
      difference = (INT_W + 1)'(setup_max[head]) - (INT_W + 1)'(running_max[head]);
      setup_shift[head] = difference > (INT_W + 1)'(SHIFT_SATURATION) ?
          SHIFT_W'(SHIFT_SATURATION) : SHIFT_W'(difference);
      // -m_new, from m_new so that m_new = -512 stays in range
      magnitude = int_to_fp32(setup_max[head]);
      setup_offset[head] = setup_max[head] == '0 ? '0 : {!magnitude[31], magnitude[30:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_state   <= EXP_IDLE;
      exp_token   <= '0;
      exp_buffer  <= 1'b0;
      running_max <= {HEADS{INT_MIN}};
    end else begin
      case (exp_state)
        EXP_IDLE: begin
          if (exp_marker) running_max <= {HEADS{INT_MIN}};
          if (exp_start) begin
            exp_state  <= EXP_SETUP;
            exp_buffer <= page_queue_head.buffer;
          end
        end
        EXP_SETUP: begin
          for (int head = 0; head < HEADS; head++) begin
            if (exp_info.active[head]) running_max[head] <= setup_max[head];
          end
          exp_token <= '0;
          exp_state <= EXP_ISSUE;
        end
        EXP_ISSUE: begin
          exp_token <= exp_token + 1'b1;
          if (exp_buffer_release) exp_state <= EXP_IDLE;
        end
        default: exp_state <= EXP_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (exp_start) exp_info <= page_info[page_queue_head.buffer];
    if (exp_state == EXP_SETUP) exp_offset <= setup_offset;
  end

  always_comb begin
    for (int head = 0; head < HEADS; head++) begin
      exp_lane_valid[head] = exp_issue && exp_info.active[head] && !exp_info.masked[exp_token];
    end
  end

  // EXP2 LANES
  // The adder rounds after its last flop and exp2 shifts before its first, so the offset sum
  // is registered between them.
  logic  [HEADS-1:0] lane_sum_valid;
  fp32_t [HEADS-1:0] lane_sum;
  logic  [HEADS-1:0] lane_x_valid;
  fp32_t [HEADS-1:0] lane_x;
  logic  [HEADS-1:0] lane_exp_valid;
  fp32_t [HEADS-1:0] lane_exp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_x_valid <= '0;
    else if (lane_sum_valid != '0 || lane_x_valid != '0) lane_x_valid <= lane_sum_valid;
  end

  always_ff @(posedge clk) begin
    for (int head = 0; head < HEADS; head++) begin
      if (lane_sum_valid[head]) lane_x[head] <= lane_sum[head];
    end
  end

  for (genvar head = 0; head < HEADS; head++) begin : g_lane
    shr_fp32_add u_offset (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (exp_lane_valid[head]),
        .in_a     (logit_buffer[exp_buffer][exp_token][head]),
        .in_b     (exp_offset[head]),
        .out_valid(lane_sum_valid[head]),
        .out_sum  (lane_sum[head])
    );

    shr_softmax_exp2 u_exp2 (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (lane_x_valid[head]),
        .in_x      (lane_x[head]),
        .out_valid (lane_exp_valid[head]),
        .out_result(lane_exp[head])
    );
  end

  // Token and last flag ride beside the lanes.
  logic [PROB_LATENCY:1]              lane_pipe_valid;
  logic [PROB_LATENCY:1][TOKEN_W-1:0] lane_pipe_token;
  logic [PROB_LATENCY:1]              lane_pipe_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lane_pipe_valid <= '0;
    else if (exp_issue || lane_pipe_valid != '0)
      lane_pipe_valid <= {lane_pipe_valid[PROB_LATENCY-1:1], exp_issue};
  end

  always_ff @(posedge clk) begin
    if (exp_issue) begin
      lane_pipe_token[1] <= exp_token;
      lane_pipe_last[1]  <= exp_buffer_release;
    end
    for (int stage = 2; stage <= PROB_LATENCY; stage++) begin
      if (lane_pipe_valid[stage-1]) begin
        lane_pipe_token[stage] <= lane_pipe_token[stage-1];
        lane_pipe_last[stage]  <= lane_pipe_last[stage-1];
      end
    end
  end

  // STAGING BUFFER
  // Masked tokens and inactive heads get +0.
  fp32_t [TOKENS-1:0][  HEADS-1:0] stage_prob;
  job_t                            stage_job;
  page_t                           stage_page;
  logic  [ HEADS-1:0][SHIFT_W-1:0] stage_shift;
  logic  [ HEADS-1:0]              stage_active;
  logic  [TOKENS-1:0]              stage_masked;
  logic                            stage_complete;
  logic                            stage_move;
  logic                            out_full;

  assign stage_move = stage_complete && !out_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_busy <= 1'b0;
      stage_complete <= 1'b0;
    end else begin
      if (exp_start) stage_busy <= 1'b1;
      else if (stage_move) stage_busy <= 1'b0;
      if (lane_pipe_valid[PROB_LATENCY] && lane_pipe_last[PROB_LATENCY]) stage_complete <= 1'b1;
      else if (stage_move) stage_complete <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (exp_state == EXP_SETUP) begin
      stage_job <= exp_info.job;
      stage_page <= exp_info.page;
      stage_shift <= setup_shift;
      stage_active <= exp_info.active;
      stage_masked <= exp_info.masked;
    end
    if (lane_pipe_valid[PROB_LATENCY]) begin
      for (int head = 0; head < HEADS; head++) begin
        stage_prob[lane_pipe_token[PROB_LATENCY]][head] <=
            lane_exp_valid[head] ? lane_exp[head] : '0;
      end
    end
  end

  // PROBABILITY OUTPUT
  logic              prob_take;
  logic              prob_withdraw;
  logic              out_summed;
  logic [ HEADS-1:0] out_active;
  logic [TOKENS-1:0] out_masked;
  logic              sum_done;

  assign prob_take = softmax_mul_prob_valid && mul_softmax_prob_ready;

  // The page stays until the multiply array has taken it and its sums are read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      softmax_mul_prob_valid <= 1'b0;
      out_full <= 1'b0;
      out_summed <= 1'b0;
    end else begin
      if (stage_move) softmax_mul_prob_valid <= 1'b1;
      else if (prob_take || prob_withdraw) softmax_mul_prob_valid <= 1'b0;
      if (stage_move) out_full <= 1'b1;
      else if (out_full && !softmax_mul_prob_valid && out_summed) out_full <= 1'b0;
      if (stage_move) out_summed <= 1'b0;
      else if (sum_done) out_summed <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_move) begin
      softmax_mul_prob <= '{
          job: stage_job,
          page: stage_page,
          shift: stage_shift,
          prob: stage_prob
      };
      out_active <= stage_active;
      out_masked <= stage_masked;
    end
  end

  // SUM QUEUE
  sum_entry_t             sum_queue_entry;
  logic                   sum_queue_push;
  logic                   sum_queue_valid;
  logic                   sum_queue_pop;
  sum_entry_t             sum_queue_head;

  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [QUEUE_W:0] sum_queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sum_queue_push = page_queue_pop;
  assign sum_queue_entry = '{
          marker: page_queue_head.marker,
          job: page_queue_head.job,
          status: page_queue_head.status
      };

  shr_fifo #(
      .WIDTH($bits(sum_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_sum_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(sum_queue_push),
      .push_ready(sum_queue_ready),
      .push_data (sum_queue_entry),
      .pop_valid (sum_queue_valid),
      .pop_ready (sum_queue_pop),
      .pop_data  (sum_queue_head),
      .count     (sum_queue_count)
  );

  // RUNNING SUMS
  // One adder serves the heads in turn, so each head's sum gets a term at most every four
  // cycles and the three-cycle add closes its loop whatever the head count.
  typedef enum logic [1:0] {
    SUM_IDLE,
    SUM_RESCALE,
    SUM_ADD,
    SUM_DRAIN
  } sum_state_e;

  sum_state_e                                sum_state;
  logic       [SLOT_COUNT_W-1:0]             sum_slot;
  fp32_t      [       HEADS-1:0]             running_sum;
  logic                                      sum_marker;
  logic                                      sum_start;
  logic                                      sum_issue;
  logic       [     TOKEN_W-1:0]             sum_token;
  logic       [      HEAD_W-1:0]             sum_head;
  logic       [   ADD_LATENCY:1]             sum_pending;
  logic       [   ADD_LATENCY:1][HEAD_W-1:0] sum_pending_head;
  logic                                      sum_result_valid;
  fp32_t                                     sum_result;

  assign sum_token = sum_slot[SLOT_COUNT_W-1:HEAD_W];
  assign sum_head = sum_slot[HEAD_W-1:0];
  assign sum_marker = sum_state == SUM_IDLE && sum_queue_valid && sum_queue_head.marker &&
      !softmax_output_sums_valid;
  assign sum_start = sum_state == SUM_IDLE && sum_queue_valid && !sum_queue_head.marker &&
      out_full && !out_summed;
  assign sum_queue_pop = sum_marker || sum_start;
  assign sum_issue = sum_state == SUM_ADD && out_active[sum_head] && !out_masked[sum_token];
  assign sum_done = sum_state == SUM_ADD && sum_slot == '1;

  // An error marker withdraws its job's page, which the multiply array will never take.
  assign prob_withdraw = sum_marker && sum_queue_head.status != STATUS_OK &&
      softmax_mul_prob_valid && softmax_mul_prob.job == sum_queue_head.job;

  shr_fp32_add u_sum (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sum_issue),
      .in_a     (running_sum[sum_head]),
      .in_b     (softmax_mul_prob.prob[sum_token][sum_head]),
      .out_valid(sum_result_valid),
      .out_sum  (sum_result)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_state <= SUM_IDLE;
      sum_slot <= '0;
      sum_pending <= '0;
    end else begin
      if (sum_issue || sum_pending != '0) sum_pending <= {sum_pending[ADD_LATENCY-1:1], sum_issue};
      case (sum_state)
        SUM_IDLE:  if (sum_start) sum_state <= SUM_RESCALE;
        SUM_RESCALE: begin
          sum_slot  <= '0;
          sum_state <= SUM_ADD;
        end
        SUM_ADD: begin
          sum_slot <= sum_slot + 1'b1;
          if (sum_done) sum_state <= SUM_DRAIN;
        end
        SUM_DRAIN: if (sum_pending == '0) sum_state <= SUM_IDLE;
        default:   sum_state <= SUM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (sum_issue) sum_pending_head[1] <= sum_head;
    for (int stage = 2; stage <= ADD_LATENCY; stage++) begin
      if (sum_pending[stage-1]) sum_pending_head[stage] <= sum_pending_head[stage-1];
    end
  end

  // The sums restart at +0 after each end marker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_sum <= '0;
    end else begin
      if (sum_marker) running_sum <= '0;
      for (int head = 0; head < HEADS; head++) begin
        if (sum_state == SUM_RESCALE && out_active[head])
          running_sum[head] <= fp32_rescale(running_sum[head], softmax_mul_prob.shift[head]);
      end
      if (sum_result_valid) running_sum[sum_pending_head[ADD_LATENCY]] <= sum_result;
    end
  end

  // SUMS OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) softmax_output_sums_valid <= 1'b0;
    else if (sum_marker) softmax_output_sums_valid <= 1'b1;
    else if (softmax_output_sums_valid && output_softmax_sums_ready)
      softmax_output_sums_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (sum_marker) begin
      softmax_output_sums <= '{job: sum_queue_head.job, totals: running_sum};
    end
  end

endmodule
