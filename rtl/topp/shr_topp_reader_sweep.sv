// Job slots, pass schedule and burst sequence of the stream reader.
module shr_topp_reader_sweep
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DISPATCH
    input  logic      fe_reader_job_valid,
    output logic      reader_fe_job_ready,
    input  topp_job_t fe_reader_job,

    // CUTS AND SKIPS
    input logic [JOBS-1:0] cut,
    input logic [JOBS-1:0] skipped,

    // CREDITS
    input logic beat_room,   // a whole burst of beats is free in the landing FIFO
    input logic entry_room,
    input logic read_room,

    // REQUEST TO THE AR STAGE
    output logic                          issue_valid,
    output logic                          issue_marker,
    output logic        [BURST_LEN_W-1:0] issue_beats,
    output addr_t                         issue_addr,
    output side_entry_t                   issue_entry,
    input  logic                          issue_taken,

    output logic idle
);

  localparam int unsigned COUNT_W = BEAT_W + 1;  // beats of a row, 1 to 16,384
  localparam int unsigned BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int unsigned LINE_SHIFT = $clog2(BURST_BEATS * BEAT_BYTES);
  localparam int unsigned LINE_W = ADDR_W - LINE_SHIFT;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [BURST_LEN_W-1:0] burst_len_t;

  typedef struct packed {
    logic last;  // the burst ends the row
    burst_len_t length;
  } burst_size_t;

  // A burst is min(left, room) beats, room running to the next 512-byte boundary, and it ends
  // the row when the beats left fit.
  function automatic burst_size_t burst_size(input count_t left, input burst_len_t room);
    logic fits;
    fits = left[COUNT_W-1:BURST_LEN_W] == '0 && left[BURST_LEN_W-1:0] <= room;
    return '{last: fits, length: fits ? left[BURST_LEN_W-1:0] : room};
  endfunction

  function automatic pass_e next_pass(input pass_e pass);
    case (pass)
      PASS_MAX: return PASS_COARSE;
      PASS_COARSE: return PASS_FINE;
      default: return PASS_SAMPLE;
    endcase
  endfunction

  // WAITING JOB
  // One job is taken ahead of the one being issued, so that its first burst follows the end
  // marker of the previous job at once.
  logic waiting_valid;
  logic waiting_valid_next;
  job_t waiting_job;
  status_t waiting_status;
  logic waiting_greedy;
  addr_t waiting_row;
  count_t waiting_beats;
  lane_mask_t waiting_mask;
  logic job_accept;
  logic promote;
  count_t accept_beats;
  lane_mask_t accept_mask;

  assign job_accept = fe_reader_job_valid && reader_fe_job_ready;
  assign waiting_valid_next = (waiting_valid && !promote) || job_accept;

  // Beats of the row and valid lanes of its last beat. A job that failed validation can carry
  // any length; its values are never used.
  assign accept_beats = count_t'((fe_reader_job.length + LENGTH_W'(LANES - 1)) >> LANE_W);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      accept_mask[lane] = fe_reader_job.length[LANE_W-1:0] == '0 ||
          LANE_W'(lane) < fe_reader_job.length[LANE_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_valid <= 1'b0;
      reader_fe_job_ready <= 1'b0;
    end else begin
      waiting_valid <= waiting_valid_next;
      reader_fe_job_ready <= !waiting_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      waiting_job <= fe_reader_job.job;
      waiting_status <= fe_reader_job.status;
      waiting_greedy <= fe_reader_job.greedy;
      waiting_row <= fe_reader_job.row;
      waiting_beats <= accept_beats;
      waiting_mask <= accept_mask;
    end
  end

  // First burst of a sweep, up to the first 512-byte boundary
  burst_len_t  waiting_room;
  burst_size_t waiting_first;

  assign waiting_room = burst_len_t'(BURST_BEATS) -
      burst_len_t'(waiting_row[LINE_SHIFT-1:BEAT_SHIFT]);
  assign waiting_first = burst_size(waiting_beats, waiting_room);

  // ACTIVE JOB
  logic active_valid;
  logic active_ending;  // no burst left, the end marker is due
  pass_e active_sweep;
  job_t active_job;
  status_t active_status;
  logic active_greedy;
  addr_t active_row;
  count_t active_beats;
  lane_mask_t active_mask;
  burst_len_t active_first_len;
  logic active_first_last;

  // NEXT BURST
  addr_t burst_addr;
  beat_t burst_beat;
  count_t burst_left;  // beats from burst_beat to the row's end
  burst_len_t burst_len;
  logic burst_last;

  // ISSUE DECISION
  // A cut ends the job where it stands. A skip lets the fine sweep run to the row's end and
  // stops the sample sweep, whose reads would only be discarded; one that comes during the fine
  // sweep stops the sample sweep before its first burst.
  logic stop;
  logic marker_due;
  logic more_sweeps;
  logic burst_taken;
  logic marker_taken;

  assign stop = cut[active_job] || (skipped[active_job] && active_sweep == PASS_SAMPLE);
  assign marker_due = active_ending || stop;
  assign more_sweeps = !active_greedy && active_sweep != PASS_SAMPLE;

  assign issue_valid = active_valid &&
      (marker_due ? entry_room : beat_room && entry_room && read_room);
  assign issue_marker = marker_due;
  assign burst_taken = issue_taken && !marker_due;
  assign marker_taken = issue_taken && marker_due;
  assign promote = waiting_valid && (!active_valid || marker_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_valid  <= 1'b0;
      active_ending <= 1'b0;
      active_sweep  <= PASS_MAX;
    end else begin
      if (promote) begin
        active_valid  <= 1'b1;
        active_ending <= waiting_status != STATUS_OK;
        active_sweep  <= PASS_MAX;
      end else if (marker_taken) begin
        active_valid  <= 1'b0;
        active_ending <= 1'b0;
      end else if (burst_taken && burst_last) begin
        if (more_sweeps) active_sweep <= next_pass(active_sweep);
        else active_ending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (promote) begin
      active_job <= waiting_job;
      active_status <= waiting_status;
      active_greedy <= waiting_greedy;
      active_row <= waiting_row;
      active_beats <= waiting_beats;
      active_mask <= waiting_mask;
      active_first_len <= waiting_first.length;
      active_first_last <= waiting_first.last;
    end
  end

  // BURST SEQUENCE
  // Every burst after the first of a sweep starts on a 512-byte boundary, so the next address is
  // the following line and only the beat count needs a subtract.
  count_t following_left;
  burst_size_t following;

  assign following_left = burst_left - count_t'(burst_len);
  assign following = burst_size(following_left, burst_len_t'(BURST_BEATS));

  always_ff @(posedge clk) begin
    if (promote) begin
      burst_addr <= waiting_row;
      burst_beat <= '0;
      burst_left <= waiting_beats;
      burst_len  <= waiting_first.length;
      burst_last <= waiting_first.last;
    end else if (burst_taken && burst_last) begin
      burst_addr <= active_row;
      burst_beat <= '0;
      burst_left <= active_beats;
      burst_len  <= active_first_len;
      burst_last <= active_first_last;
    end else if (burst_taken) begin
      burst_addr <= {burst_addr[ADDR_W-1:LINE_SHIFT] + LINE_W'(1), LINE_SHIFT'(0)};
      burst_beat <= burst_beat + beat_t'(burst_len);
      burst_left <= following_left;
      burst_len  <= following.length;
      burst_last <= following.last;
    end
  end

  // SIDE-QUEUE ENTRY
  // The end marker names the sweep in which the job ended.
  always_comb begin
    issue_entry = '{
        end_marker: 1'b0,
        job: active_job,
        sweep: active_sweep,
        beats: burst_len,
        first_beat: burst_beat,
        last: burst_last,
        last_mask: burst_last ? active_mask : '1,
        status: STATUS_OK
    };
    if (marker_due) begin
      issue_entry.end_marker = 1'b1;
      issue_entry.beats = '0;
      issue_entry.first_beat = '0;
      issue_entry.last = 1'b0;
      issue_entry.last_mask = '0;
      issue_entry.status = active_status;
    end
  end

  assign issue_beats = burst_len;
  assign issue_addr = burst_addr;
  assign idle = !waiting_valid && !active_valid;

endmodule
