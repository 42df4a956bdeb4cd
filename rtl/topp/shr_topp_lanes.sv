// Lanes: pass-1 maximum and judgement, keys and weights of passes 2 to 4.
module shr_topp_lanes
  import shr_topp_pkg::*;
  import shr_fp_pkg::FP32_ADD_LATENCY;
  import shr_fp_pkg::FP32_MUL_LATENCY;
(
    input logic clk,
    input logic rst_n,

    // DISPATCH
    input logic      fe_units_job_valid,
    input topp_job_t fe_units_job,

    // STREAM
    input logic         buffer_lanes_beat_valid,
    input stream_beat_t buffer_lanes_beat,

    // LANE BEATS
    output logic       lanes_hist_beat_valid,
    output lane_beat_t lanes_hist_beat,
    output logic       lanes_select_beat_valid,
    output lane_beat_t lanes_select_beat,

    // EVENTS
    output logic lanes_buffer_max_ready_valid,
    output job_t lanes_buffer_max_ready_job,
    output logic lanes_stream_cut_valid,
    output job_t lanes_stream_cut_job,

    output logic lanes_fe_idle
);

  // Stage n holds a beat n edges after it was on the port. The tree result is in stage 4, the
  // multiplier takes its operands from stage 3 and the lanes' key registers are stage 8.
  localparam int unsigned JUDGE_STAGE = $clog2(LANES);
  localparam int unsigned SCALE_STAGE = FP32_ADD_LATENCY;
  localparam int unsigned KEY_STAGE = FP32_ADD_LATENCY + FP32_MUL_LATENCY + 1;
  localparam int unsigned OUT_STAGE = KEY_STAGE + 2;
  localparam order_t ORDER_ZERO = 32'h8000_0000;

  // Ordering of flushed FP32 values as unsigned words, with both zeros equal
  function automatic order_t logit_order(input fp32_t logit);
    if (logit[30:23] == '0) return ORDER_ZERO;
    return logit[31] ? ~logit : {1'b1, logit[30:0]};
  endfunction

  typedef struct packed {
    logic end_marker;
    job_t job;
    pass_e pass;
    beat_t beat;
    logic first;
    logic last;
    lane_mask_t mask;
    logic error;
    resp_t resp;
    logic changed;
    status_t status;
  } meta_t;

  // JOB PARAMETERS
  fp32_t [JOBS-1:0] job_scale;
  logic  [JOBS-1:0] job_greedy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_greedy <= '0;
    else if (fe_units_job_valid) job_greedy[fe_units_job.job] <= fe_units_job.greedy;
  end

  always_ff @(posedge clk) begin
    if (fe_units_job_valid) job_scale[fe_units_job.job] <= fe_units_job.scale;
  end

  // RUNNING MAXIMUM
  logic max_found;
  order_t max_order;
  fp32_t max_value;
  token_t max_index;

  // ENTRY
  // A pass-1 beat loads the tree's leaves only, and a beat of passes 2 to 4 the subtractors'
  // operands only.
  logic compare_load;
  logic arith_load;
  fp32_t [LANES-1:0] entry_logit;
  order_t [LANES-1:0] entry_order;
  lane_mask_t entry_sign;
  lane_mask_t entry_found;
  lane_mask_t entry_nonfinite;
  lane_mask_t entry_above;
  meta_t entry_meta;

  assign compare_load = buffer_lanes_beat_valid && !buffer_lanes_beat.end_marker &&
      buffer_lanes_beat.pass == PASS_MAX;
  assign arith_load = buffer_lanes_beat_valid && !buffer_lanes_beat.end_marker &&
      buffer_lanes_beat.pass != PASS_MAX;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      entry_logit[lane] = buffer_lanes_beat.data[32*lane+:32];
      entry_order[lane] = logit_order(entry_logit[lane]);
      entry_sign[lane] = entry_logit[lane][31];
      entry_found[lane] = buffer_lanes_beat.mask[lane] && entry_logit[lane][30:23] != '1;
      entry_nonfinite[lane] = buffer_lanes_beat.mask[lane] && entry_logit[lane][30:23] == '1 &&
          (!entry_logit[lane][31] || entry_logit[lane][22:0] != '0);
      entry_above[lane] = buffer_lanes_beat.mask[lane] && (entry_nonfinite[lane] ||
          (entry_found[lane] && entry_order[lane] > max_order));
    end

    entry_meta = '{
        end_marker: buffer_lanes_beat.end_marker,
        job: buffer_lanes_beat.job,
        pass: buffer_lanes_beat.pass,
        beat: buffer_lanes_beat.beat,
        first: buffer_lanes_beat.first,
        last: buffer_lanes_beat.last,
        mask: buffer_lanes_beat.mask,
        error: buffer_lanes_beat.error,
        resp: buffer_lanes_beat.resp,
        changed: arith_load && entry_above != '0,
        status: buffer_lanes_beat.status
    };
  end

  // STAGES
  // Pass-1 beats end at the judgement, so later stages load only for passes 2 to 4 and end
  // markers. Stage OUT_STAGE is the output register.
  logic [OUT_STAGE-1:1] stage_valid;
  logic [OUT_STAGE-1:1] stage_valid_next;
  meta_t [OUT_STAGE:1] stage_meta;
  job_end_t [OUT_STAGE:JUDGE_STAGE+1] stage_job_end;
  logic hist_valid_next;
  logic select_valid_next;
  meta_t out_meta;

  always_comb begin
    stage_valid_next[1] = buffer_lanes_beat_valid;
    for (int stage = 2; stage < OUT_STAGE; stage++) begin
      stage_valid_next[stage] = stage_valid[stage-1];
    end
    stage_valid_next[JUDGE_STAGE+1] = stage_valid[JUDGE_STAGE] &&
        (stage_meta[JUDGE_STAGE].end_marker || stage_meta[JUDGE_STAGE].pass != PASS_MAX);

    out_meta = stage_meta[OUT_STAGE-1];
    hist_valid_next = stage_valid[OUT_STAGE-1] &&
        (out_meta.end_marker || out_meta.pass == PASS_COARSE || out_meta.pass == PASS_FINE);
    select_valid_next = stage_valid[OUT_STAGE-1] && !out_meta.end_marker &&
        out_meta.pass == PASS_SAMPLE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      lanes_hist_beat_valid <= 1'b0;
      lanes_select_beat_valid <= 1'b0;
    end else begin
      stage_valid <= stage_valid_next;
      lanes_hist_beat_valid <= hist_valid_next;
      lanes_select_beat_valid <= select_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid_next[1]) stage_meta[1] <= entry_meta;
    for (int stage = 2; stage < OUT_STAGE; stage++) begin
      if (stage_valid_next[stage]) stage_meta[stage] <= stage_meta[stage-1];
    end
    if (hist_valid_next || select_valid_next) stage_meta[OUT_STAGE] <= out_meta;
  end

  // PASS-1 TREE
  logic tree_found;
  order_t tree_order;
  logic tree_zero_sign;
  logic [LANE_W-1:0] tree_lane;
  logic tree_nonfinite;

  shr_topp_lanes_max u_max (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (compare_load),
      .in_found     (entry_found),
      .in_order     (entry_order),
      .in_sign      (entry_sign),
      .in_nonfinite (entry_nonfinite != '0),
      .out_found    (tree_found),
      .out_order    (tree_order),
      .out_zero_sign(tree_zero_sign),
      .out_lane     (tree_lane),
      .out_nonfinite(tree_nonfinite)
  );

  // PASS-1 JUDGEMENT
  // Beats are judged in stream order. The first failure fixes the job's status and cuts it, and
  // later beats of the job change nothing until its end marker, which takes the stamp and clears
  // the job state for the next job.
  logic judge_marker;
  logic judge_beat;
  logic judge_clean;
  logic job_failed;
  status_t job_status;
  logic tree_above;
  logic max_update;
  logic found_after;
  logic fail;
  status_t fail_status;
  logic release_max;
  fp32_t tree_value;
  job_end_t stamp;

  // Beat in the judge stage
  assign judge_marker = stage_valid[JUDGE_STAGE] && stage_meta[JUDGE_STAGE].end_marker;
  assign judge_beat = stage_valid[JUDGE_STAGE] && !stage_meta[JUDGE_STAGE].end_marker &&
      stage_meta[JUDGE_STAGE].pass == PASS_MAX && !job_failed;
  assign judge_clean = judge_beat && !stage_meta[JUDGE_STAGE].error && !tree_nonfinite;
  assign tree_above = tree_found && (!max_found || tree_order > max_order);
  assign max_update = judge_clean && tree_above;
  assign found_after = max_found || tree_found;
  assign fail = judge_beat && (stage_meta[JUDGE_STAGE].error || tree_nonfinite ||
      (stage_meta[JUDGE_STAGE].last && !found_after));
  assign release_max = judge_clean && stage_meta[JUDGE_STAGE].last && found_after &&
      !job_greedy[stage_meta[JUDGE_STAGE].job];

  always_comb begin
    if (stage_meta[JUDGE_STAGE].error) fail_status = read_status(stage_meta[JUDGE_STAGE].resp);
    else if (tree_nonfinite) fail_status = STATUS_NONFINITE;
    else fail_status = STATUS_NO_FINITE;

    if (tree_order == ORDER_ZERO) tree_value = {tree_zero_sign, 31'd0};
    else if (tree_order[31]) tree_value = {1'b0, tree_order[30:0]};
    else tree_value = ~tree_order;

    stamp = '{
        job: stage_meta[JUDGE_STAGE].job,
        status: STATUS_OK,
        pass: PASS_MAX,
        ran: 1'b1,
        skipped: 1'b0,
        argmax: '0,
        max: '0
    };
    if (stage_meta[JUDGE_STAGE].status != STATUS_OK) begin
      stamp.status = stage_meta[JUDGE_STAGE].status;
      stamp.ran = 1'b0;
    end else if (job_failed) begin
      stamp.status = job_status;
    end else if (max_found) begin
      stamp.argmax = max_index;
      stamp.max = max_value;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_failed <= 1'b0;
      job_status <= STATUS_OK;
      max_found <= 1'b0;
      lanes_stream_cut_valid <= 1'b0;
      lanes_stream_cut_job <= '0;
      lanes_buffer_max_ready_valid <= 1'b0;
      lanes_buffer_max_ready_job <= '0;
    end else begin
      if (judge_marker) begin
        job_failed <= 1'b0;
        job_status <= STATUS_OK;
        max_found  <= 1'b0;
      end else begin
        if (fail) begin
          job_failed <= 1'b1;
          job_status <= fail_status;
        end
        if (max_update) max_found <= 1'b1;
      end

      lanes_stream_cut_valid <= fail;
      if (fail) lanes_stream_cut_job <= stage_meta[JUDGE_STAGE].job;
      lanes_buffer_max_ready_valid <= release_max;
      if (release_max) lanes_buffer_max_ready_job <= stage_meta[JUDGE_STAGE].job;
    end
  end

  always_ff @(posedge clk) begin
    if (max_update) begin
      max_order <= tree_order;
      max_value <= tree_value;
      max_index <= {stage_meta[JUDGE_STAGE].beat, tree_lane};
    end
  end

  // END MARKER STAMPS
  // A stamp moves with its end marker only. The output register takes zero with a beat.
  always_ff @(posedge clk) begin
    if (judge_marker) stage_job_end[JUDGE_STAGE+1] <= stamp;
    for (int stage = JUDGE_STAGE + 2; stage < OUT_STAGE; stage++) begin
      if (stage_valid[stage-1] && stage_meta[stage-1].end_marker) begin
        stage_job_end[stage] <= stage_job_end[stage-1];
      end
    end
    if (hist_valid_next || select_valid_next) begin
      stage_job_end[OUT_STAGE] <= out_meta.end_marker ? stage_job_end[OUT_STAGE-1] : '0;
    end
  end

  // LANES
  fp32_t max_negated;
  fp32_t scale_s3;
  lane_mask_t keyed_s9;
  key_t [LANES-1:0] key_s9;
  weight_t [LANES-1:0] weight_s9;
  logic key_load_s7;
  logic weight_load_s8;

  assign max_negated = {~max_value[31], max_value[30:0]};
  assign scale_s3 = job_scale[stage_meta[SCALE_STAGE].job];
  assign key_load_s7 = stage_valid[KEY_STAGE];
  assign weight_load_s8 = stage_valid[OUT_STAGE-1];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    shr_topp_lane u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .arith_load    (arith_load),
        .logit         (entry_logit[lane]),
        .max_negated   (max_negated),
        .scale_s3      (scale_s3),
        .lane_valid_s7 (stage_meta[KEY_STAGE].mask[lane] && !stage_meta[KEY_STAGE].end_marker),
        .key_load_s7   (key_load_s7),
        .weight_load_s8(weight_load_s8),
        .keyed_s9      (keyed_s9[lane]),
        .key_s9        (key_s9[lane]),
        .weight_s9     (weight_s9[lane])
    );
  end

  // OUTPUTS
  // Both ports show the one output register. An end marker has no keyed lane, and a beat has a
  // zero stamp.
  lane_beat_t out_beat;

  always_comb begin
    out_beat = '{
        end_marker: stage_meta[OUT_STAGE].end_marker,
        job: stage_meta[OUT_STAGE].job,
        pass: stage_meta[OUT_STAGE].pass,
        beat: stage_meta[OUT_STAGE].beat,
        first: stage_meta[OUT_STAGE].first,
        last: stage_meta[OUT_STAGE].last,
        error: stage_meta[OUT_STAGE].error,
        resp: stage_meta[OUT_STAGE].resp,
        changed: stage_meta[OUT_STAGE].changed,
        keyed: keyed_s9,
        key: key_s9,
        weight: weight_s9,
        job_end: stage_job_end[OUT_STAGE]
    };
  end

  assign lanes_hist_beat   = out_beat;
  assign lanes_select_beat = out_beat;

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lanes_fe_idle <= 1'b1;
    else
      lanes_fe_idle <= stage_valid_next == '0 && !hist_valid_next && !select_valid_next &&
        !fail && !release_max;
  end

endmodule
