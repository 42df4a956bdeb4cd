// Assertions on the histogram unit: judgement, one outcome per job, end-marker order and stamps, scans and enables.
module shr_topp_hist_checker
  import shr_topp_pkg::*;
#(
    localparam int unsigned END_COUNT_W = $clog2(JOBS + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         lanes_hist_beat_valid,
    input lane_beat_t                   lanes_hist_beat,
    input logic                         hist_select_total_valid,
    input total_t                       hist_select_total,
    input logic                         select_hist_target_valid,
    input target_t                      select_hist_target,
    input logic                         hist_select_nucleus_valid,
    input nucleus_t                     hist_select_nucleus,
    input logic                         hist_buffer_bin_ready_valid,
    input job_t                         hist_buffer_bin_ready_job,
    input logic                         hist_stream_cut_valid,
    input job_t                         hist_stream_cut_job,
    input logic                         hist_stream_skip_valid,
    input job_t                         hist_stream_skip_job,
    input logic                         hist_select_end_valid,
    input job_end_t                     hist_select_end,
    input logic                         hist_fe_idle,
    // internal state
    input logic                         phase_idle,
    input logic                         phase_target,
    input logic                         job_start,
    input logic                         job_live,
    input job_t                         job_tag,
    input bin_t                         job_b1,
    input logic                         level_clear_s1,
    input lane_mask_t                   update_valid_s1,
    input logic                         updates_s2,
    input logic                         updates_s3,
    input logic                         updates_s4,
    input logic                         scan_read_valid,
    input logic                         scan_start,
    input logic                         total_start,
    input logic                         scan_busy,
    input logic                         marker_ready,
    input logic                         marker_pop,
    input logic       [END_COUNT_W-1:0] marker_count
);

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
      assert (!hist_select_total_valid && !hist_select_nucleus_valid &&
              !hist_buffer_bin_ready_valid && !hist_stream_cut_valid && !hist_stream_skip_valid &&
              !hist_select_end_valid)
      else $error("histogram output valid during reset");
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !armed);

  logic beat_in;
  logic level_beat_in;
  logic marker_in;

  assign beat_in = lanes_hist_beat_valid && !lanes_hist_beat.end_marker;
  assign level_beat_in = beat_in &&
      (lanes_hist_beat.pass == PASS_COARSE || lanes_hist_beat.pass == PASS_FINE);
  assign marker_in = lanes_hist_beat_valid && lanes_hist_beat.end_marker;

  // STREAM ASSUMPTIONS
  // The holds of the buffer keep every beat of a level away from a level still
  // being finished, and the lanes pass the histogram no beat of pass 1 or 4.
  level_beats_only :
  assert property (beat_in |-> level_beat_in);

  beats_only_between_levels :
  assert property (level_beat_in |-> phase_idle);

  marker_names_its_job :
  assert property (marker_in |-> lanes_hist_beat.job_end.job == lanes_hist_beat.job);

  target_when_awaited :
  assert property (select_hist_target_valid |-> phase_target && select_hist_target.job == job_tag);

  no_job_over_waiting_marker :
  assert property (job_start |-> marker_count == '0 || (marker_count == 1 && marker_pop));

  marker_finds_room :
  assert property (marker_in |-> marker_ready);

  // SCANS AND ENABLES
  // A lane's register file is read by an update one cycle after a keyed beat
  // of pass 2 or 3, or by a scan, and the two never meet.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    update_from_keyed_beat :
    assert property (update_valid_s1[lane] |-> $past(
        level_beat_in && lanes_hist_beat.keyed[lane] && !lanes_hist_beat.error &&
        !lanes_hist_beat.changed
    ));
  end

  lane_mask_t keyed_in_b1;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++)
    keyed_in_b1[lane] = lanes_hist_beat.keyed[lane] &&
        lanes_hist_beat.key[lane][KEY_W-1-:BIN_W] == job_b1;
  end

  fine_updates_in_b1 :
  assert property (level_beat_in && lanes_hist_beat.pass == PASS_FINE && !lanes_hist_beat.error &&
      !lanes_hist_beat.changed |=> (update_valid_s1 & ~$past(
      keyed_in_b1
  )) == '0);

  scan_alone :
  assert property (scan_read_valid |-> update_valid_s1 == '0 && !updates_s2 && !updates_s3 &&
      !updates_s4 && !level_clear_s1);

  scan_starts_empty :
  assert property (scan_start || total_start |-> !updates_s2 && !updates_s3 && !updates_s4 &&
      update_valid_s1 == '0);

  idle_means_quiet :
  assert property (hist_fe_idle |-> !scan_read_valid && update_valid_s1 == '0 && !updates_s2 &&
      !updates_s3 && !updates_s4 && !scan_busy && marker_count == '0 && phase_idle);

  // EVENTS
  skip_with_nucleus :
  assert property (hist_stream_skip_valid |-> hist_select_nucleus_valid &&
      hist_select_nucleus.skipped && hist_select_nucleus.job == hist_stream_skip_job &&
      hist_select_nucleus.key_limit[BIN_W-1:0] == '1);

  nucleus_skip_flag :
  assert property (hist_select_nucleus_valid |-> hist_select_nucleus.skipped ==
      hist_stream_skip_valid);

  bin_ready_alone :
  assert property (hist_buffer_bin_ready_valid |-> !hist_stream_skip_valid &&
      !hist_select_nucleus_valid && !hist_stream_cut_valid);

  nonzero_total :
  assert property (hist_select_total_valid |-> hist_select_total.total != '0);

  // END MARKERS
  // Ends leave in arrival order, at least a cycle after they arrive. One with
  // a status leaves unchanged; the histogram stamps only status, pass and skip.
  localparam int unsigned MARKER_MODEL = 2 * JOBS;

  job_end_t arrived[MARKER_MODEL];
  int markers_in;
  int ends_out;
  job_end_t arrived_head;
  status_t arrived_status;

  assign arrived_head   = arrived[ends_out%MARKER_MODEL];
  assign arrived_status = arrived_head.status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      markers_in <= 0;
      ends_out   <= 0;
    end else begin
      if (marker_in) begin
        arrived[markers_in%MARKER_MODEL] <= lanes_hist_beat.job_end;
        markers_in <= markers_in + 1;
      end
      if (hist_select_end_valid) ends_out <= ends_out + 1;
    end
  end

  end_after_arrival :
  assert property (hist_select_end_valid |-> ends_out < markers_in);

  end_in_order :
  assert property (hist_select_end_valid |-> hist_select_end.job == arrived_head.job &&
      hist_select_end.ran == arrived_head.ran && hist_select_end.argmax == arrived_head.argmax &&
      hist_select_end.max == arrived_head.max);

  failed_end_unchanged :
  assert property (hist_select_end_valid && arrived_status != STATUS_OK |->
      hist_select_end == arrived_head);

  stamped_pass_is_a_level :
  assert property (hist_select_end_valid && arrived_status == STATUS_OK &&
      hist_select_end != arrived_head |-> hist_select_end.pass == PASS_COARSE ||
      hist_select_end.pass == PASS_FINE);

  // ONE OUTCOME PER JOB
  // A top-p job that reaches pass 2 gets exactly one nucleus or one cut before
  // its end marker leaves, and the end of a cut job carries a failure.
  logic tracking;
  job_t tracked_job;
  int   outcomes;
  logic outcome_now;
  logic cut_now;

  assign outcome_now = tracking && ((hist_select_nucleus_valid &&
      hist_select_nucleus.job == tracked_job) ||
      (hist_stream_cut_valid && hist_stream_cut_job == tracked_job));
  assign cut_now = tracking && hist_stream_cut_valid && hist_stream_cut_job == tracked_job;

  logic tracked_cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      outcomes <= 0;
      tracked_cut <= 1'b0;
    end else begin
      if (job_start) begin
        tracking <= 1'b1;
        tracked_job <= lanes_hist_beat.job;
        outcomes <= 0;
        tracked_cut <= 1'b0;
      end else begin
        if (outcome_now) outcomes <= outcomes + 1;
        if (cut_now) tracked_cut <= 1'b1;
        if (hist_select_end_valid && tracking && hist_select_end.job == tracked_job)
          tracking <= 1'b0;
      end
    end
  end

  at_most_one_outcome :
  assert property (outcome_now |-> outcomes == 0);

  outcome_before_end :
  assert property (hist_select_end_valid && tracking && hist_select_end.job == tracked_job &&
      arrived_status == STATUS_OK |-> outcomes == 1);

  cut_end_fails :
  assert property (hist_select_end_valid && tracking && hist_select_end.job == tracked_job &&
      tracked_cut |-> hist_select_end.status != STATUS_OK);

  live_until_end :
  assert property (tracking && !hist_select_end_valid |-> job_live && job_tag == tracked_job);

  // COVER
  skip_seen :
  cover property (hist_stream_skip_valid);

  fine_nucleus_seen :
  cover property (hist_select_nucleus_valid && !hist_select_nucleus.skipped);

  scan_stop_first_bin :
  cover property (hist_buffer_bin_ready_valid && job_b1 == '0);

  scan_stop_last_bin :
  cover property (hist_buffer_bin_ready_valid && job_b1 == '1);

  marker_queued_behind_level :
  cover property (marker_count == 2);

endmodule

bind shr_topp_hist shr_topp_hist_checker u_hist_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .lanes_hist_beat_valid      (lanes_hist_beat_valid),
    .lanes_hist_beat            (lanes_hist_beat),
    .hist_select_total_valid    (hist_select_total_valid),
    .hist_select_total          (hist_select_total),
    .select_hist_target_valid   (select_hist_target_valid),
    .select_hist_target         (select_hist_target),
    .hist_select_nucleus_valid  (hist_select_nucleus_valid),
    .hist_select_nucleus        (hist_select_nucleus),
    .hist_buffer_bin_ready_valid(hist_buffer_bin_ready_valid),
    .hist_buffer_bin_ready_job  (hist_buffer_bin_ready_job),
    .hist_stream_cut_valid      (hist_stream_cut_valid),
    .hist_stream_cut_job        (hist_stream_cut_job),
    .hist_stream_skip_valid     (hist_stream_skip_valid),
    .hist_stream_skip_job       (hist_stream_skip_job),
    .hist_select_end_valid      (hist_select_end_valid),
    .hist_select_end            (hist_select_end),
    .hist_fe_idle               (hist_fe_idle),
    .phase_idle                 (phase == PHASE_IDLE),
    .phase_target               (phase == PHASE_TARGET),
    .job_start                  (job_start),
    .job_live                   (job_live),
    .job_tag                    (job_tag),
    .job_b1                     (job_b1),
    .level_clear_s1             (level_clear_s1),
    .update_valid_s1            (update_valid_s1),
    .updates_s2                 (updates_s2),
    .updates_s3                 (updates_s3),
    .updates_s4                 (updates_s4),
    .scan_read_valid            (scan_read_valid),
    .scan_start                 (scan_start),
    .total_start                (total_start),
    .scan_busy                  (scan_busy),
    .marker_ready               (marker_ready),
    .marker_pop                 (marker_pop),
    .marker_count               (marker_count)
);
