// Histogram of the top-p sampler: judges passes 2 and 3, keeps the lane histograms and finds the nucleus.
module shr_topp_hist
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // BEATS AND END MARKERS FROM THE LANES
    input logic       lanes_hist_beat_valid,
    input lane_beat_t lanes_hist_beat,

    // TOTAL AND TARGET
    output logic    hist_select_total_valid,
    output total_t  hist_select_total,
    input  logic    select_hist_target_valid,
    input  target_t select_hist_target,

    // NUCLEUS
    output logic     hist_select_nucleus_valid,
    output nucleus_t hist_select_nucleus,

    // STREAM EVENTS
    output logic hist_buffer_bin_ready_valid,
    output job_t hist_buffer_bin_ready_job,
    output logic hist_stream_cut_valid,
    output job_t hist_stream_cut_job,
    output logic hist_stream_skip_valid,
    output job_t hist_stream_skip_job,

    // JOB END
    output logic     hist_select_end_valid,
    output job_end_t hist_select_end,

    output logic hist_fe_idle
);

  localparam bin_t LAST_FINE_BIN = bin_t'(BINS - 1);
  localparam int unsigned END_W = $bits(job_end_t);
  localparam int unsigned END_COUNT_W = $clog2(JOBS + 1);

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,  // beats of a level are taken
    PHASE_DRAIN  = 3'd1,  // last beat of a level in the update pipeline
    PHASE_TOTAL  = 3'd2,  // lane totals in the adder tree
    PHASE_TARGET = 3'd3,  // Z sent, target awaited
    PHASE_START  = 3'd4,  // scan starts
    PHASE_SCAN   = 3'd5
  } phase_e;

  phase_e phase;

  // JOB STATE
  // One job at a time reaches the histogram. A job is live from the first beat
  // of its pass 2 until its end marker leaves.
  logic job_live;
  job_t job_tag;
  logic job_failed;
  status_t job_status;
  logic job_skipped;
  pass_e job_level;  // last level judged, or the pass of the failure
  bin_t job_b1;
  sum_t job_target;
  sum_t job_below_weight;
  length_t job_below_count;

  // INTAKE AND JUDGEMENT
  // Beats are judged in stream order. A failing beat cuts the job, and every
  // later beat of it is ignored until its end marker.
  lane_beat_t beat;
  logic beat_level;
  logic beat_own;
  logic beat_known;
  logic beat_judged;
  logic beat_fails;
  logic job_start;
  logic level_clear;
  logic level_end;
  status_t beat_status;
  logic marker_in;
  lane_mask_t update_valid;

  assign beat = lanes_hist_beat;
  assign beat_level = lanes_hist_beat_valid && !beat.end_marker &&
      (beat.pass == PASS_COARSE || beat.pass == PASS_FINE);
  assign beat_own = job_live && job_tag == beat.job;
  assign beat_known = beat_own || (beat.first && beat.pass == PASS_COARSE);
  assign beat_judged = beat_level && beat_known && !(beat_own && job_failed);
  assign beat_fails = beat_judged && (beat.error || beat.changed);
  assign beat_status = beat.error ? read_status(beat.resp) : STATUS_CHANGED;
  assign job_start = beat_judged && beat.first && beat.pass == PASS_COARSE;
  assign level_clear = beat_judged && beat.first;
  assign level_end = beat_judged && beat.last && !beat_fails;
  assign marker_in = lanes_hist_beat_valid && beat.end_marker;

  // Coarse level: every keyed token, bin k[13:7]. Fine level: keyed tokens of
  // bin b1 only, bin k[6:0].
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      update_valid[lane] = beat_judged && !beat_fails && beat.keyed[lane] &&
          (beat.pass == PASS_COARSE || beat.key[lane][KEY_W-1-:BIN_W] == job_b1);
    end
  end

  // UPDATE STAGE
  // The clear is held once per lane, since each copy drives the lane's 128
  // valid bits and its total.
  logic level_clear_s1;
  lane_mask_t lane_clear_s1;
  lane_mask_t update_valid_s1;
  bin_t [LANES-1:0] update_bin_s1;
  weight_t [LANES-1:0] update_weight_s1;
  logic updates_s2;
  logic updates_s3;
  logic updates_s4;
  logic updates_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_clear_s1 <= 1'b0;
      lane_clear_s1 <= '0;
      update_valid_s1 <= '0;
      updates_s2 <= 1'b0;
      updates_s3 <= 1'b0;
      updates_s4 <= 1'b0;
    end else begin
      level_clear_s1 <= level_clear;
      lane_clear_s1 <= {LANES{level_clear}};
      update_valid_s1 <= update_valid;
      updates_s2 <= |update_valid_s1;
      updates_s3 <= updates_s2;
      updates_s4 <= updates_s3;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_update
    always_ff @(posedge clk) begin
      if (update_valid[lane]) begin
        update_bin_s1[lane] <= beat.pass == PASS_COARSE ? beat.key[lane][KEY_W-1-:BIN_W] :
            beat.key[lane][BIN_W-1:0];
        update_weight_s1[lane] <= beat.weight[lane];
      end
    end
  end

  // The last write of a level lands in s4, and the lane totals settle before it.
  assign updates_busy = level_clear_s1 || (|update_valid_s1) || updates_s2 || updates_s3 ||
      updates_s4;

  // LANES
  logic scan_read_valid;
  bin_t scan_read_bin;
  logic [LANES-1:0][BIN_SUM_W-1:0] lane_read_weight_s3;
  logic [LANES-1:0][BIN_COUNT_W-1:0] lane_read_count_s3;
  lane_mask_t total_load_s2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    shr_topp_hist_lane u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .level_clear_s1  (lane_clear_s1[lane]),
        .update_valid_s1 (update_valid_s1[lane]),
        .update_bin_s1   (update_bin_s1[lane]),
        .update_weight_s1(update_weight_s1[lane]),
        .scan_read_valid (scan_read_valid),
        .scan_read_bin   (scan_read_bin),
        .total_load_s2   (total_load_s2[lane]),
        .read_weight_s3  (lane_read_weight_s3[lane]),
        .read_count_s3   (lane_read_count_s3[lane])
    );
  end

  // SCAN
  logic total_start;
  logic scan_start;
  sum_t scan_base_weight;
  length_t scan_base_count;
  logic total_valid;
  sum_t total;
  logic done_valid;
  logic done_found;
  bin_t done_bin;
  sum_t done_weight;
  length_t done_count;
  sum_t done_bin_weight;
  length_t done_bin_count;
  logic scan_busy;

  assign total_start = phase == PHASE_DRAIN && !updates_busy && job_level == PASS_COARSE;
  assign scan_start  = phase == PHASE_START;

  // The base is taken at the level's first beat, so that the start of the
  // running sum adds registers alone.
  always_ff @(posedge clk) begin
    if (level_clear) begin
      scan_base_weight <= beat.pass == PASS_COARSE ? '0 : job_below_weight;
      scan_base_count  <= beat.pass == PASS_COARSE ? '0 : job_below_count;
    end
  end

  shr_topp_hist_scan u_scan (
      .clk                (clk),
      .rst_n              (rst_n),
      .total_start        (total_start),
      .scan_start         (scan_start),
      .scan_target        (job_target),
      .scan_base_weight   (scan_base_weight),
      .scan_base_count    (scan_base_count),
      .scan_read_valid    (scan_read_valid),
      .scan_read_bin      (scan_read_bin),
      .total_load_s2      (total_load_s2),
      .lane_read_weight_s3(lane_read_weight_s3),
      .lane_read_count_s3 (lane_read_count_s3),
      .total_valid        (total_valid),
      .total              (total),
      .done_valid         (done_valid),
      .done_found         (done_found),
      .done_bin           (done_bin),
      .done_weight        (done_weight),
      .done_count         (done_count),
      .done_bin_weight    (done_bin_weight),
      .done_bin_count     (done_bin_count),
      .busy               (scan_busy)
  );

  // OUTCOMES
  logic target_taken;
  logic total_zero;
  logic total_sent;
  logic coarse_done;
  logic fine_done;
  logic skip;
  logic outcome_fails;

  assign target_taken = phase == PHASE_TARGET && select_hist_target_valid &&
      select_hist_target.job == job_tag;
  assign total_zero = phase == PHASE_TOTAL && total_valid && total == '0;
  assign total_sent = phase == PHASE_TOTAL && total_valid && total != '0;
  assign coarse_done = phase == PHASE_SCAN && done_valid && done_found && job_level == PASS_COARSE;
  assign fine_done = phase == PHASE_SCAN && done_valid && done_found && job_level == PASS_FINE;
  assign skip = coarse_done && done_bin_count == length_t'(1);
  assign outcome_fails = total_zero || (phase == PHASE_SCAN && done_valid && !done_found);

  // PHASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= PHASE_IDLE;
    else begin
      case (phase)
        PHASE_IDLE: if (level_end) phase <= PHASE_DRAIN;
        PHASE_DRAIN:
        if (!updates_busy) phase <= job_level == PASS_COARSE ? PHASE_TOTAL : PHASE_START;
        PHASE_TOTAL: if (total_valid) phase <= total_zero ? PHASE_IDLE : PHASE_TARGET;
        PHASE_TARGET: if (target_taken) phase <= PHASE_START;
        PHASE_START: phase <= PHASE_SCAN;
        PHASE_SCAN: if (done_valid) phase <= PHASE_IDLE;
        default: phase <= PHASE_IDLE;
      endcase
    end
  end

  // JOB STATE UPDATES
  job_end_t marker_head;
  logic marker_pop;
  logic marker_own;

  assign marker_own = job_live && job_tag == marker_head.job;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live <= 1'b0;
      job_tag <= '0;
      job_failed <= 1'b0;
      job_status <= STATUS_OK;
      job_skipped <= 1'b0;
      job_level <= PASS_COARSE;
    end else begin
      if (job_start) begin
        job_live <= 1'b1;
        job_tag <= beat.job;
        job_skipped <= 1'b0;
      end else if (marker_pop && marker_own) begin
        job_live <= 1'b0;
      end

      if (beat_fails) begin
        job_failed <= 1'b1;
        job_status <= beat_status;
      end else if (job_start) begin
        job_failed <= 1'b0;
        job_status <= STATUS_OK;
      end else if (outcome_fails) begin
        job_failed <= 1'b1;
        job_status <= STATUS_CHANGED;
      end

      if (level_clear) job_level <= beat.pass;
      if (skip) job_skipped <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (target_taken) job_target <= select_hist_target.target;
  end

  always_ff @(posedge clk) begin
    if (coarse_done) begin
      job_b1 <= done_bin;
      job_below_weight <= done_weight - done_bin_weight;
      job_below_count <= done_count - done_bin_count;
    end
  end

  // TOTAL AND NUCLEUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_select_total_valid   <= 1'b0;
      hist_select_nucleus_valid <= 1'b0;
    end else begin
      hist_select_total_valid   <= total_sent;
      hist_select_nucleus_valid <= skip || fine_done;
    end
  end

  always_ff @(posedge clk) begin
    if (total_sent) hist_select_total <= '{job: job_tag, total: total};
  end

  always_ff @(posedge clk) begin
    if (skip || fine_done) begin
      hist_select_nucleus <= '{
          job: job_tag,
          key_limit: {skip ? done_bin : job_b1, skip ? LAST_FINE_BIN : done_bin},
          weight: done_weight,
          count: done_count,
          skipped: skip
      };
    end
  end

  // STREAM EVENTS
  logic bin_ready;
  logic cut;

  assign bin_ready = coarse_done && !skip;
  assign cut = beat_fails || outcome_fails;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_buffer_bin_ready_valid <= 1'b0;
      hist_stream_cut_valid <= 1'b0;
      hist_stream_skip_valid <= 1'b0;
    end else begin
      hist_buffer_bin_ready_valid <= bin_ready;
      hist_stream_cut_valid <= cut;
      hist_stream_skip_valid <= skip;
    end
  end

  always_ff @(posedge clk) begin
    if (bin_ready) hist_buffer_bin_ready_job <= job_tag;
  end

  always_ff @(posedge clk) begin
    if (cut) hist_stream_cut_job <= beat_fails ? beat.job : job_tag;
  end

  always_ff @(posedge clk) begin
    if (skip) hist_stream_skip_job <= job_tag;
  end

  // END MARKERS
  // Markers wait while a level is finished, so each one leaves after the
  // nucleus or cut of its job. At most one per job in flight can be queued.
  /* verilator lint_off UNUSEDSIGNAL */
  logic marker_ready;  // for the checker: a marker always finds room
  /* verilator lint_on UNUSEDSIGNAL */
  logic marker_valid;
  logic [END_COUNT_W-1:0] marker_count;
  job_end_t marker_stamped;

  shr_fifo #(
      .WIDTH(END_W),
      .DEPTH(JOBS)
  ) u_markers (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(marker_in),
      .push_ready(marker_ready),
      .push_data (beat.job_end),
      .pop_valid (marker_valid),
      .pop_ready (marker_pop),
      .pop_data  (marker_head),
      .count     (marker_count)
  );

  assign marker_pop = marker_valid && phase == PHASE_IDLE;

  // A job that reached the histogram with no status from earlier takes its
  // judgement here. Any other marker passes unchanged.
  always_comb begin
    marker_stamped = marker_head;
    if (marker_own && marker_head.status == STATUS_OK) begin
      marker_stamped.status  = job_status;
      marker_stamped.pass    = job_level;
      marker_stamped.skipped = job_skipped;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hist_select_end_valid <= 1'b0;
    else hist_select_end_valid <= marker_pop;
  end

  always_ff @(posedge clk) begin
    if (marker_pop) hist_select_end <= marker_stamped;
  end

  // The beat index is not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t unused_beat_index;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_beat_index = beat.beat;

  // IDLE
  logic outputs_valid;

  assign outputs_valid = hist_select_total_valid || hist_select_nucleus_valid ||
      hist_buffer_bin_ready_valid || hist_stream_cut_valid || hist_stream_skip_valid ||
      hist_select_end_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hist_fe_idle <= 1'b1;
    else
      hist_fe_idle <= !lanes_hist_beat_valid && !updates_busy &&
          phase == PHASE_IDLE && !scan_busy && marker_count == '0 && !outputs_valid;
  end

endmodule
