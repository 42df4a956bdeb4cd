// Assertions on the sampler's lanes: output order, events per job, operand loads and idle.
module shr_topp_lanes_checker
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      fe_units_job_valid,
    input topp_job_t fe_units_job,

    input logic         buffer_lanes_beat_valid,
    input stream_beat_t buffer_lanes_beat,

    input logic       lanes_hist_beat_valid,
    input lane_beat_t lanes_hist_beat,
    input logic       lanes_select_beat_valid,
    input lane_beat_t lanes_select_beat,

    input logic lanes_buffer_max_ready_valid,
    input job_t lanes_buffer_max_ready_job,
    input logic lanes_stream_cut_valid,
    input job_t lanes_stream_cut_job,

    input logic lanes_fe_idle,

    // internal state
    input logic compare_load,
    input logic arith_load,
    input logic key_load,  // the lanes' key registers
    input logic weight_load,  // the lanes' weight registers, one stage after the key
    input logic key_marker,  // the key stage holds an end marker
    input pass_e key_pass,
    input logic judge_marker,
    input status_t judge_status,  // validation status of the judged end marker
    input logic job_failed,
    input logic max_found
);

  localparam int unsigned COUNT_W = BEAT_W + 3;  // beats of passes 2 to 4 of one job

  typedef logic [COUNT_W-1:0] count_t;

  // Properties start two edges after reset, so that every helper flop holds a real cycle.
  // Each is one expression on the clock edge, the form the proof tool reads.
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

  logic in_beat;
  logic hist_marker;
  logic out_beat;
  lane_beat_t out;

  assign in_beat = buffer_lanes_beat_valid && !buffer_lanes_beat.end_marker;
  assign hist_marker = lanes_hist_beat_valid && lanes_hist_beat.end_marker;
  assign out_beat = lanes_select_beat_valid || (lanes_hist_beat_valid &&
      !lanes_hist_beat.end_marker);
  assign out = lanes_select_beat_valid ? lanes_select_beat : lanes_hist_beat;

  // RESET
  // Checked from the second edge of a reset, since a reset that starts with the simulation
  // reaches the flops only on the first edge. The count is a plain variable with an initial
  // value, so that a random start state leaves it alone.
  int reset_edges = 0;
  always @(posedge clk) reset_edges <= rst_n ? 0 : reset_edges + 1;

  a_quiet_in_reset :
  assert property (@(posedge clk) rst_n || reset_edges == 0 || (!lanes_hist_beat_valid &&
      !lanes_select_beat_valid && !lanes_buffer_max_ready_valid && !lanes_stream_cut_valid))
  else $error("lanes output valid in reset");

  // PER-JOB RECORDS
  // Each is set by an event of a tag and cleared when the tag is dispatched again.
  logic   [JOBS-1:0] greedy;
  logic   [JOBS-1:0] cut_seen;
  logic   [JOBS-1:0] ready_seen;
  logic   [JOBS-1:0] ended;
  logic   [JOBS-1:0] sampled;
  pass_e  [JOBS-1:0] out_pass;
  count_t [JOBS-1:0] beats_in;
  count_t [JOBS-1:0] beats_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      greedy <= '0;
      cut_seen <= '0;
      ready_seen <= '0;
      ended <= '0;
      sampled <= '0;
      out_pass <= '0;
      beats_in <= '0;
      beats_out <= '0;
    end else begin
      if (lanes_stream_cut_valid) cut_seen[lanes_stream_cut_job] <= 1'b1;
      if (lanes_buffer_max_ready_valid) ready_seen[lanes_buffer_max_ready_job] <= 1'b1;
      if (hist_marker) ended[lanes_hist_beat.job] <= 1'b1;
      if (lanes_select_beat_valid) sampled[lanes_select_beat.job] <= 1'b1;
      if (out_beat) out_pass[out.job] <= out.pass;
      if (arith_load) beats_in[buffer_lanes_beat.job] <= beats_in[buffer_lanes_beat.job] + 1'b1;
      if (out_beat) beats_out[out.job] <= beats_out[out.job] + 1'b1;
      if (fe_units_job_valid) begin
        greedy[fe_units_job.job] <= fe_units_job.greedy;
        cut_seen[fe_units_job.job] <= 1'b0;
        ready_seen[fe_units_job.job] <= 1'b0;
        ended[fe_units_job.job] <= 1'b0;
        sampled[fe_units_job.job] <= 1'b0;
        out_pass[fe_units_job.job] <= PASS_COARSE;
        beats_in[fe_units_job.job] <= '0;
        beats_out[fe_units_job.job] <= '0;
      end
    end
  end

  // INPUT CONTRACT
  // A beat of pass 2 to 4 is held at the buffer until the lanes release m, so it never meets a
  // pass-1 beat of its job in the tree, and never comes for a job that the lanes cut.
  a_late_pass_after_release :
  assert property (@(posedge clk) !rst_n || !armed || (!in_beat ||
      buffer_lanes_beat.pass == PASS_MAX || ready_seen[buffer_lanes_beat.job]))
  else
    $error(
        "pass-%0d beat of job %0d before its maximum",
        buffer_lanes_beat.pass + 1,
        buffer_lanes_beat.job
    );

  a_no_late_pass_after_cut :
  assert property (@(posedge clk) !rst_n || !armed || (!in_beat ||
      buffer_lanes_beat.pass == PASS_MAX || !cut_seen[buffer_lanes_beat.job]))
  else
    $error(
        "pass-%0d beat of job %0d after the lanes cut it",
        buffer_lanes_beat.pass + 1,
        buffer_lanes_beat.job
    );

  a_marker_after_pass_one :
  assert property (@(posedge clk) !rst_n || !armed || (!judge_marker || judge_status != STATUS_OK ||
      job_failed || max_found))
  else $error("end marker of a job whose pass 1 was neither judged nor failed");

  // OUTPUT ORDER
  // The two ports share one register, and a job's beats leave pass after pass, its end marker
  // last, after every beat of passes 2 to 4 that entered.
  a_one_port_a_cycle :
  assert property (@(posedge clk) !rst_n || !armed || !(lanes_hist_beat_valid &&
      lanes_select_beat_valid))
  else $error("hist and select beats in one cycle");

  a_hist_passes :
  assert property (@(posedge clk) !rst_n || !armed || (!lanes_hist_beat_valid ||
      lanes_hist_beat.end_marker || lanes_hist_beat.pass inside {PASS_COARSE, PASS_FINE}))
  else $error("pass-%0d beat on the histogram port", lanes_hist_beat.pass + 1);

  a_select_passes :
  assert property (@(posedge clk) !rst_n || !armed || (!lanes_select_beat_valid ||
      (!lanes_select_beat.end_marker && lanes_select_beat.pass == PASS_SAMPLE)))
  else $error("end marker or pass-%0d beat on the selector port", lanes_select_beat.pass + 1);

  a_nothing_after_marker :
  assert property (@(posedge clk) !rst_n || !armed || (!(lanes_hist_beat_valid ||
      lanes_select_beat_valid) || !ended[out.job]))
  else $error("output of job %0d after its end marker", out.job);

  a_marker_after_samples :
  assert property (@(posedge clk) !rst_n || !armed || (!lanes_hist_beat_valid ||
      lanes_hist_beat.end_marker || !sampled[lanes_hist_beat.job]))
  else $error("histogram beat of job %0d after its pass-4 beats", lanes_hist_beat.job);

  a_passes_in_order :
  assert property (@(posedge clk) !rst_n || !armed || (!out_beat || out.pass >= out_pass[out.job]))
  else
    $error("pass-%0d beat of job %0d after pass %0d", out.pass + 1, out.job, out_pass[out.job] + 1);

  a_marker_after_every_beat :
  assert property (@(posedge clk) !rst_n || !armed || (!hist_marker ||
      beats_out[lanes_hist_beat.job] == beats_in[lanes_hist_beat.job]))
  else
    $error(
        "end marker of job %0d with %0d of %0d beats sent",
        lanes_hist_beat.job,
        beats_out[lanes_hist_beat.job],
        beats_in[lanes_hist_beat.job]
    );

  a_marker_quiet :
  assert property (@(posedge clk) !rst_n || !armed || (!hist_marker ||
      (lanes_hist_beat.keyed == '0 && !lanes_hist_beat.changed)))
  else $error("end marker with keyed lanes or a changed flag");

  // EVENTS
  // One cut at most per job, a release only for a top-p job that was not cut, and neither
  // after the job's end marker.
  a_cut_once :
  assert property (@(posedge clk) !rst_n || !armed || (!lanes_stream_cut_valid ||
      !cut_seen[lanes_stream_cut_job]))
  else $error("second cut of job %0d", lanes_stream_cut_job);

  a_release_once :
  assert property (@(posedge clk) !rst_n || !armed || (!lanes_buffer_max_ready_valid ||
      (!ready_seen[lanes_buffer_max_ready_job] && !cut_seen[lanes_buffer_max_ready_job] &&
       !greedy[lanes_buffer_max_ready_job])))
  else
    $error(
        "max-ready of job %0d repeated, after a cut or for a greedy job", lanes_buffer_max_ready_job
    );

  a_release_or_cut_alone :
  assert property (@(posedge clk) !rst_n || !armed || !(lanes_buffer_max_ready_valid &&
      lanes_stream_cut_valid))
  else $error("max-ready and cut in one cycle");

  a_events_before_marker :
  assert property (@(posedge clk) !rst_n || !armed || ((!lanes_stream_cut_valid ||
      !ended[lanes_stream_cut_job]) && (!lanes_buffer_max_ready_valid ||
      !ended[lanes_buffer_max_ready_job])))
  else $error("cut or max-ready after the job's end marker");

  // OPERAND LOADS
  // The tree's leaves load only with a pass-1 beat, the subtractors' operands only with a beat
  // of passes 2 to 4, never both.
  a_compare_load_with_pass_one :
  assert property (@(posedge clk) !rst_n || !armed || (!compare_load ||
      (in_beat && buffer_lanes_beat.pass == PASS_MAX)))
  else $error("compare path loaded without a pass-1 beat");

  a_arith_load_with_late_pass :
  assert property (@(posedge clk) !rst_n || !armed || (!arith_load ||
      (in_beat && buffer_lanes_beat.pass != PASS_MAX)))
  else $error("subtract path loaded without a beat of passes 2 to 4");

  a_key_load_after_judgement :
  assert property (@(posedge clk) !rst_n || !armed ||
      !(key_load && !key_marker && key_pass == PASS_MAX))
  else $error("key registers loaded for a pass-1 beat");

  // The weight registers take the key of the beat that the key registers held, so they load on
  // the edge after every key load and on no other.
  logic key_load_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) key_load_held <= 1'b0;
    else key_load_held <= key_load;
  end

  a_weight_load_after_key :
  assert property (@(posedge clk) !rst_n || !armed || weight_load == key_load_held)
  else
    $error(
        weight_load ? "weight registers loaded with no key load on the edge before" :
            "weight registers idle after a key load"
    );

  a_every_beat_loads :
  assert property (@(posedge clk) !rst_n || !armed || (!in_beat || compare_load || arith_load))
  else $error("beat taken without an operand load");

  // IDLE
  a_idle_quiet :
  assert property (@(posedge clk) !rst_n || !armed || (!lanes_fe_idle || (!lanes_hist_beat_valid &&
      !lanes_select_beat_valid && !lanes_buffer_max_ready_valid && !lanes_stream_cut_valid)))
  else $error("lanes idle with an output valid");

  logic input_held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) input_held <= 1'b0;
    else input_held <= buffer_lanes_beat_valid;
  end

  a_idle_after_input :
  assert property (@(posedge clk) !rst_n || !armed || !(input_held && lanes_fe_idle))
  else $error("lanes idle one cycle after taking a beat");

  // COVER
  c_cut :
  cover property (@(posedge clk) lanes_stream_cut_valid);
  c_release :
  cover property (@(posedge clk) lanes_buffer_max_ready_valid);
  c_sample_beat :
  cover property (@(posedge clk) lanes_select_beat_valid);
  c_marker_after_sample :
  cover property (@(posedge clk) hist_marker && sampled[lanes_hist_beat.job]);

  // Fields and inputs no property reads
  logic unused_inputs;
  assign unused_inputs = ^{
    fe_units_job.status,
    fe_units_job.row,
    fe_units_job.length,
    fe_units_job.scale,
    fe_units_job.top_p,
    fe_units_job.draw
  };

endmodule

bind shr_topp_lanes shr_topp_lanes_checker u_lanes_checker (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .fe_units_job_valid          (fe_units_job_valid),
    .fe_units_job                (fe_units_job),
    .buffer_lanes_beat_valid     (buffer_lanes_beat_valid),
    .buffer_lanes_beat           (buffer_lanes_beat),
    .lanes_hist_beat_valid       (lanes_hist_beat_valid),
    .lanes_hist_beat             (lanes_hist_beat),
    .lanes_select_beat_valid     (lanes_select_beat_valid),
    .lanes_select_beat           (lanes_select_beat),
    .lanes_buffer_max_ready_valid(lanes_buffer_max_ready_valid),
    .lanes_buffer_max_ready_job  (lanes_buffer_max_ready_job),
    .lanes_stream_cut_valid      (lanes_stream_cut_valid),
    .lanes_stream_cut_job        (lanes_stream_cut_job),
    .lanes_fe_idle               (lanes_fe_idle),
    .compare_load                (compare_load),
    .arith_load                  (arith_load),
    .key_load                    (key_load_s7),
    .weight_load                 (weight_load_s8),
    .key_marker                  (stage_meta[KEY_STAGE].end_marker),
    .key_pass                    (stage_meta[KEY_STAGE].pass),
    .judge_marker                (judge_marker),
    .judge_status                (stage_meta[JUDGE_STAGE].status),
    .job_failed                  (job_failed),
    .max_found                   (max_found)
);
