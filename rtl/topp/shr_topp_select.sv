// Selector: target and draw on one multiplier, the pass-4 judgement, and the job results.
module shr_topp_select
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DISPATCH
    input logic      fe_units_job_valid,
    input topp_job_t fe_units_job,

    // PASS-4 BEATS
    input logic       lanes_select_beat_valid,
    input lane_beat_t lanes_select_beat,

    // TARGET AND NUCLEUS
    input  logic     hist_select_total_valid,
    input  total_t   hist_select_total,
    output logic     select_hist_target_valid,
    output target_t  select_hist_target,
    input  logic     hist_select_nucleus_valid,
    input  nucleus_t hist_select_nucleus,

    // END MARKERS
    input logic     hist_select_end_valid,
    input job_end_t hist_select_end,

    // HOLD RELEASE AND CUT
    output logic select_buffer_sample_ready_valid,
    output job_t select_buffer_sample_ready_job,
    output logic select_stream_cut_valid,
    output job_t select_stream_cut_job,

    // RESULTS
    output logic        select_fe_result_valid,
    output job_result_t select_fe_result,

    output logic select_fe_idle
);

  localparam int unsigned TOP_P_FRACTION_W = P_W - 1;
  localparam int unsigned OPERAND_W = DRAW_W;
  localparam int unsigned PRODUCT_W = SUM_W + OPERAND_W;
  localparam int unsigned PREFIX_W = WEIGHT_W + LANE_W;
  localparam int unsigned MARKER_DELAY = 3;  // prefix stages and one; see END MARKERS
  localparam pass_count_t PASSES_GREEDY = PASS_COUNT_W'(1);
  localparam pass_count_t PASSES_SAMPLE = PASS_COUNT_W'(4);
  localparam logic [TOP_P_FRACTION_W-1:0] ROUND_UP = '1;

  typedef enum logic {
    USE_TARGET = 1'b0,
    USE_DRAW   = 1'b1
  } mul_use_e;

  typedef struct packed {
    mul_use_e use_kind;
    job_t job;
  } mul_tag_t;

  typedef struct packed {
    job_t job;
    beat_t beat;
    logic last;
    logic fail;  // read error or changed logits
    status_t fail_status;
    sum_t draw_remainder;  // r of the job, for its first beat
  } beat_info_t;

  // JOB PARAMETERS
  // Taken at dispatch and when the nucleus arrives, one set per tag.
  top_p_t [JOBS-1:0] job_top_p;
  draw_t [JOBS-1:0] job_draw;
  logic [JOBS-1:0] job_greedy;
  key_t [JOBS-1:0] job_key_limit;
  length_t [JOBS-1:0] job_count;
  logic [JOBS-1:0] job_skipped;
  sum_t [JOBS-1:0] job_remainder;  // r

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_greedy <= '0;
    end else begin
      for (int tag = 0; tag < JOBS; tag++) begin
        if (fe_units_job_valid && fe_units_job.job == job_t'(tag)) begin
          job_greedy[tag] <= fe_units_job.greedy;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < JOBS; tag++) begin
      if (fe_units_job_valid && fe_units_job.job == job_t'(tag)) begin
        job_top_p[tag] <= fe_units_job.top_p;
        job_draw[tag]  <= fe_units_job.draw;
      end
      if (hist_select_nucleus_valid && hist_select_nucleus.job == job_t'(tag)) begin
        job_key_limit[tag] <= hist_select_nucleus.key_limit;
        job_count[tag] <= hist_select_nucleus.count;
        job_skipped[tag] <= hist_select_nucleus.skipped;
      end
    end
  end

  // MULTIPLIER REQUESTS
  // A total and a nucleus each wait in a register of their own, so that neither is lost if both
  // come in one cycle. The target goes first because the histogram waits on it.
  logic total_pending;
  job_t total_pending_job;
  sum_t total_pending_sum;
  logic nucleus_pending;
  job_t nucleus_pending_job;
  sum_t nucleus_pending_sum;
  logic issue_total;
  logic issue_nucleus;

  assign issue_total   = total_pending;
  assign issue_nucleus = nucleus_pending && !total_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_pending   <= 1'b0;
      nucleus_pending <= 1'b0;
    end else begin
      total_pending   <= hist_select_total_valid;
      nucleus_pending <= hist_select_nucleus_valid || (nucleus_pending && !issue_nucleus);
    end
  end

  always_ff @(posedge clk) begin
    if (hist_select_total_valid) begin
      total_pending_job <= hist_select_total.job;
      total_pending_sum <= hist_select_total.total;
    end
    if (hist_select_nucleus_valid) begin
      nucleus_pending_job <= hist_select_nucleus.job;
      nucleus_pending_sum <= hist_select_nucleus.weight;
    end
  end

  // MULTIPLIER
  // T = ceil(p * Z / 2^16) and r = floor(u * S / 2^32).
  logic mul_in_valid;
  sum_t mul_in_a;
  logic [OPERAND_W-1:0] mul_in_b;
  logic [TOP_P_FRACTION_W-1:0] mul_in_addend;
  mul_tag_t mul_in_tag;
  logic mul_out_valid;
  logic [PRODUCT_W-1:0] mul_out_product;
  mul_tag_t mul_out_tag;
  logic mul_busy;

  always_comb begin
    mul_in_valid = issue_total || issue_nucleus;
    if (issue_total) begin
      mul_in_a = total_pending_sum;
      mul_in_b = OPERAND_W'(job_top_p[total_pending_job]);
      mul_in_addend = ROUND_UP;
      mul_in_tag = '{use_kind: USE_TARGET, job: total_pending_job};
    end else begin
      mul_in_a = nucleus_pending_sum;
      mul_in_b = job_draw[nucleus_pending_job];
      mul_in_addend = '0;
      mul_in_tag = '{use_kind: USE_DRAW, job: nucleus_pending_job};
    end
  end

  shr_topp_select_mul #(
      .A_W     (SUM_W),
      .B_W     (OPERAND_W),
      .ADDEND_W(TOP_P_FRACTION_W),
      .TAG_W   ($bits(mul_tag_t))
  ) u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mul_in_valid),
      .in_a       (mul_in_a),
      .in_b       (mul_in_b),
      .in_addend  (mul_in_addend),
      .in_tag     (mul_in_tag),
      .out_valid  (mul_out_valid),
      .out_product(mul_out_product),
      .out_tag    (mul_out_tag),
      .busy       (mul_busy)
  );

  // TARGET AND SAMPLE READY
  // r is written on the same edge that raises sample-ready, so it is in place before the
  // buffer releases the first pass-4 beat.
  logic target_done;
  logic draw_done;

  assign target_done = mul_out_valid && mul_out_tag.use_kind == USE_TARGET;
  assign draw_done   = mul_out_valid && mul_out_tag.use_kind == USE_DRAW;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_hist_target_valid <= 1'b0;
      select_buffer_sample_ready_valid <= 1'b0;
    end else begin
      select_hist_target_valid <= target_done;
      select_buffer_sample_ready_valid <= draw_done;
    end
  end

  always_ff @(posedge clk) begin
    if (target_done) begin
      select_hist_target <= '{
          job: mul_out_tag.job,
          target: mul_out_product[TOP_P_FRACTION_W+:SUM_W]
      };
    end
    if (draw_done) begin
      select_buffer_sample_ready_job <= mul_out_tag.job;
    end
    for (int tag = 0; tag < JOBS; tag++) begin
      if (draw_done && mul_out_tag.job == job_t'(tag)) begin
        job_remainder[tag] <= mul_out_product[DRAW_W+:SUM_W];
      end
    end
  end

  // NUCLEUS WEIGHTS
  // A lane weighs in only when it is keyed and its key is at most k*.
  logic beat_take;
  key_t beat_key_limit;
  weight_t [LANES-1:0] beat_weight;
  status_t beat_fail_status;
  beat_info_t beat_info;

  assign beat_take = lanes_select_beat_valid && !lanes_select_beat.end_marker &&
      lanes_select_beat.pass == PASS_SAMPLE;
  assign beat_key_limit = job_key_limit[lanes_select_beat.job];
  assign beat_fail_status = lanes_select_beat.error ? read_status(
      lanes_select_beat.resp
  ) : STATUS_CHANGED;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_weight[lane] = '0;
      if (lanes_select_beat.keyed[lane] && lanes_select_beat.key[lane] <= beat_key_limit) begin
        beat_weight[lane] = lanes_select_beat.weight[lane];
      end
    end
    beat_info = '{
        job: lanes_select_beat.job,
        beat: lanes_select_beat.beat,
        last: lanes_select_beat.last,
        fail: lanes_select_beat.error || lanes_select_beat.changed,
        fail_status: beat_fail_status,
        draw_remainder: job_remainder[lanes_select_beat.job]
    };
  end

  // PREFIX SUMS
  logic prefix_valid_s2;
  logic [LANES-1:0][PREFIX_W-1:0] prefix_s2;
  beat_info_t info_s2;
  logic prefix_busy;

  shr_topp_select_prefix #(
      .TAG_W($bits(beat_info_t))
  ) u_prefix (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (beat_take),
      .in_weight (beat_weight),
      .in_tag    (beat_info),
      .out_valid (prefix_valid_s2),
      .out_prefix(prefix_s2),
      .out_tag   (info_s2),
      .busy      (prefix_busy)
  );

  // REMAINDER LOOP
  // The remainder is r less the nucleus weight of the job's earlier beats. A lane hits when its
  // prefix exceeds the remainder. Prefixes never fall, so the hits run from the token's lane to
  // lane 15. Only the compares and the subtract are in the loop.
  logic judge_open;  // a pass-4 beat of judge_job was judged
  job_t judge_job;
  sum_t remainder;
  logic [JOBS-1:0] job_concluded;  // token found or job failed; later beats are ignored
  status_t [JOBS-1:0] job_status;
  token_t [JOBS-1:0] job_token;
  logic judge_start_s2;
  logic judge_s2;
  sum_t remainder_s2;
  logic [LANES-1:0] hit_s2;
  logic [LANE_W-1:0] hit_lane_s2;
  logic found_s2;
  logic end_s2;

  assign judge_start_s2 = !judge_open || judge_job != info_s2.job;
  assign judge_s2 = prefix_valid_s2 && !job_concluded[info_s2.job];
  assign remainder_s2 = judge_start_s2 ? info_s2.draw_remainder : remainder;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hit_s2[lane] = remainder_s2[SUM_W-1:PREFIX_W] == '0 &&
          prefix_s2[lane] > remainder_s2[PREFIX_W-1:0];
    end
    hit_lane_s2 = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (hit_s2[lane]) hit_lane_s2 = LANE_W'(lane);
    end
  end

  assign found_s2 = hit_s2[LANES-1];
  assign end_s2   = info_s2.fail || found_s2 || info_s2.last;

  // END MARKERS
  // A marker waits one cycle longer than the prefix stages, so every pass-4 beat that arrived
  // before it or with it has been judged when it is read.
  logic marker_valid;
  job_end_t marker;
  logic marker_busy;

  shr_delay_line #(
      .WIDTH ($bits(job_end_t)),
      .STAGES(MARKER_DELAY)
  ) u_marker_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hist_select_end_valid),
      .in_data  (hist_select_end),
      .out_valid(marker_valid),
      .out_data (marker),
      .busy     (marker_busy)
  );

  // JUDGE STATE
  // The outcome is kept per tag, so a marker that comes after the next job's first beats still
  // finds its own. Only the marker of the open job closes it, because two top-p jobs in a row can
  // share a tag when the jobs between them end before pass 4.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_open <= 1'b0;
      judge_job  <= '0;
    end else if (judge_s2) begin
      judge_open <= 1'b1;
      judge_job  <= info_s2.job;
    end else if (marker_valid && marker.job == judge_job) begin
      judge_open <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_concluded <= '0;
    end else begin
      for (int tag = 0; tag < JOBS; tag++) begin
        if (judge_s2 && end_s2 && info_s2.job == job_t'(tag)) begin
          job_concluded[tag] <= 1'b1;
        end else if (fe_units_job_valid && fe_units_job.job == job_t'(tag)) begin
          job_concluded[tag] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (judge_s2) begin
      remainder <= remainder_s2 - SUM_W'(prefix_s2[LANES-1]);
    end
    for (int tag = 0; tag < JOBS; tag++) begin
      if (judge_s2 && end_s2 && info_s2.job == job_t'(tag)) begin
        job_status[tag] <= info_s2.fail ? info_s2.fail_status :
            found_s2 ? STATUS_OK : STATUS_CHANGED;
        job_token[tag] <= {info_s2.beat, hit_lane_s2};
      end
    end
  end

  // CUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_stream_cut_valid <= 1'b0;
    else select_stream_cut_valid <= judge_s2 && end_s2;
  end

  always_ff @(posedge clk) begin
    if (judge_s2 && end_s2) select_stream_cut_job <= info_s2.job;
  end

  // RESULTS
  // A top-p job whose marker finds no ended judgement of its own sampled no token.
  logic concluded;
  status_t sample_status;
  job_result_t result;

  assign concluded = job_concluded[marker.job];
  assign sample_status = concluded ? job_status[marker.job] : STATUS_CHANGED;

  always_comb begin
    result = '0;
    result.job = marker.job;
    if (marker.status != STATUS_OK) begin
      result.status  = marker.status;
      result.passes  = marker.ran ? PASS_COUNT_W'(marker.pass) + 1'b1 : '0;
      result.skipped = marker.skipped;
    end else if (job_greedy[marker.job]) begin
      result.passes  = PASSES_GREEDY;
      result.skipped = marker.skipped;
      result.token   = marker.argmax;
      result.argmax  = marker.argmax;
      result.max     = marker.max;
    end else begin
      result.status  = sample_status;
      result.passes  = PASSES_SAMPLE;
      result.skipped = concluded ? job_skipped[marker.job] : marker.skipped;
      if (sample_status == STATUS_OK) begin
        result.token  = job_token[marker.job];
        result.argmax = marker.argmax;
        result.max    = marker.max;
        result.count  = job_count[marker.job];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) select_fe_result_valid <= 1'b0;
    else select_fe_result_valid <= marker_valid;
  end

  always_ff @(posedge clk) begin
    if (marker_valid) select_fe_result <= result;
  end

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_fe_idle <= 1'b1;
    end else begin
      select_fe_idle <= !fe_units_job_valid && !lanes_select_beat_valid &&
          !hist_select_total_valid && !hist_select_nucleus_valid && !hist_select_end_valid &&
          !total_pending && !nucleus_pending && !mul_busy && !prefix_busy && !marker_busy &&
          !judge_open && !select_hist_target_valid && !select_buffer_sample_ready_valid &&
          !select_stream_cut_valid && !select_fe_result_valid;
    end
  end

endmodule
