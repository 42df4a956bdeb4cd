// Stream buffer: R channel, landing FIFO, side queue, holds, cuts and in-order delivery to the lanes.
module shr_topp_buffer
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // R CHANNEL
    input  id_t   m_axi_rid,
    input  data_t m_axi_rdata,
    input  resp_t m_axi_rresp,
    input  logic  m_axi_rlast,
    input  logic  m_axi_rvalid,
    output logic  m_axi_rready,

    // READER
    input  logic        reader_buffer_entry_valid,
    input  side_entry_t reader_buffer_entry,
    output logic        buffer_reader_read_done,
    output logic        buffer_reader_beat_free,
    output logic        buffer_reader_entry_free,

    // FRONT END
    output logic       buffer_fe_desc_valid,
    output desc_beat_t buffer_fe_desc,
    input  logic       fe_units_job_valid,
    input  topp_job_t  fe_units_job,

    // HOLDS
    input logic lanes_buffer_max_ready_valid,
    input job_t lanes_buffer_max_ready_job,
    input logic hist_buffer_bin_ready_valid,
    input job_t hist_buffer_bin_ready_job,
    input logic select_buffer_sample_ready_valid,
    input job_t select_buffer_sample_ready_job,

    // CUTS AND SKIPS
    input logic lanes_stream_cut_valid,
    input job_t lanes_stream_cut_job,
    input logic hist_stream_cut_valid,
    input job_t hist_stream_cut_job,
    input logic select_stream_cut_valid,
    input job_t select_stream_cut_job,
    input logic hist_stream_skip_valid,
    input job_t hist_stream_skip_job,

    // LANES
    output logic         buffer_lanes_beat_valid,
    output stream_beat_t buffer_lanes_beat,

    // ERRORS, COUNTERS AND IDLE
    output logic       buffer_fe_err_valid,
    output err_event_t buffer_fe_err,
    output logic       buffer_fe_read_beat,
    output logic       buffer_fe_idle
);

  localparam int unsigned OFFSET_W = $clog2(BURST_BEATS);

  // R CHANNEL
  // rready rises on the first unit clock edge after reset and then holds while the clock is
  // stopped, since every logits beat has its room reserved at issue.
  logic  r_accept;
  logic  r_valid_s0;
  logic  land_s0;
  resp_t r_resp_s0;
  resp_t desc_resp_s0;  // own copy, since the landing copy fans out to every response flop
  logic  r_last_s0;
  data_t r_data_s0;

  assign r_accept = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_rready <= 1'b0;
    else m_axi_rready <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s0 <= 1'b0;
      land_s0 <= 1'b0;
      buffer_fe_desc_valid <= 1'b0;
      buffer_reader_read_done <= 1'b0;
    end else begin
      r_valid_s0 <= r_accept;
      land_s0 <= r_accept && m_axi_rid == ID_LOGITS;
      buffer_fe_desc_valid <= r_accept && m_axi_rid == ID_DESCRIPTOR;
      buffer_reader_read_done <= r_accept && m_axi_rid == ID_LOGITS && m_axi_rlast;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      r_resp_s0 <= m_axi_rresp;
      r_last_s0 <= m_axi_rlast;
      r_data_s0 <= m_axi_rdata;
    end
    if (r_accept && m_axi_rid == ID_DESCRIPTOR) desc_resp_s0 <= m_axi_rresp;
  end

  assign buffer_fe_read_beat = r_valid_s0;
  assign buffer_fe_desc = '{resp: desc_resp_s0, data: r_data_s0};

  // SIDE QUEUE
  // The head is always a burst, so its marker flag and status stay unused.
  /* verilator lint_off UNUSEDSIGNAL */
  side_entry_t head_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_done;
  logic marker_due;
  job_t marker_job;
  status_t marker_status;
  logic take_marker;
  job_t land_job;
  beat_t land_first_beat;
  logic bursts_empty;
  logic [$clog2(JOBS+1)-1:0] marker_count;

  shr_topp_buffer_side u_side (
      .clk            (clk),
      .rst_n          (rst_n),
      .push_valid     (reader_buffer_entry_valid),
      .push_entry     (reader_buffer_entry),
      .land_advance   (land_s0 && r_last_s0),
      .land_job       (land_job),
      .land_first_beat(land_first_beat),
      .head_entry     (head_entry),
      .head_done      (head_done),
      .marker_due     (marker_due),
      .marker_job     (marker_job),
      .marker_status  (marker_status),
      .marker_done    (take_marker),
      .bursts_empty   (bursts_empty),
      .marker_count   (marker_count)
  );

  // READ ERRORS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffer_fe_err_valid <= 1'b0;
    else buffer_fe_err_valid <= land_s0 && r_resp_s0[1];
  end

  always_ff @(posedge clk) begin
    if (land_s0 && r_resp_s0[1]) begin
      buffer_fe_err <= '{job: land_job, resp: r_resp_s0, beat: land_first_beat};
    end
  end

  // LANDING FIFO
  logic  take_beat;
  logic  read_beat;
  logic  beat_landed;
  logic  read_blocked;
  data_t read_data;
  resp_t read_resp;

  shr_topp_buffer_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (land_s0),
      .write_data  (r_data_s0),
      .write_resp  (r_resp_s0),
      .take        (take_beat),
      .read        (read_beat),
      .beat_landed (beat_landed),
      .read_blocked(read_blocked),
      .read_data   (read_data),
      .read_resp   (read_resp)
  );

  // JOB STATE
  // Cut, skip and released bits per tag, cleared when the tag is dispatched again. A tag
  // returns only after every event of its previous job, so the clear wins.
  logic [JOBS-1:0] cut;
  logic [JOBS-1:0] skip;
  logic [JOBS-1:0] coarse_released;
  logic [JOBS-1:0] fine_released;
  logic [JOBS-1:0] sample_released;
  logic [JOBS-1:0] cut_now;  // cut before or in this cycle

  always_comb begin
    for (int tag = 0; tag < JOBS; tag++) begin
      cut_now[tag] = cut[tag] ||
          (lanes_stream_cut_valid && lanes_stream_cut_job == job_t'(tag)) ||
          (hist_stream_cut_valid && hist_stream_cut_job == job_t'(tag)) ||
          (select_stream_cut_valid && select_stream_cut_job == job_t'(tag));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut <= '0;
      skip <= '0;
      coarse_released <= '0;
      fine_released <= '0;
      sample_released <= '0;
    end else begin
      for (int tag = 0; tag < JOBS; tag++) begin
        if (fe_units_job_valid && fe_units_job.job == job_t'(tag)) begin
          cut[tag] <= 1'b0;
          skip[tag] <= 1'b0;
          coarse_released[tag] <= 1'b0;
          fine_released[tag] <= 1'b0;
          sample_released[tag] <= 1'b0;
        end else begin
          if (cut_now[tag]) cut[tag] <= 1'b1;
          if (hist_stream_skip_valid && hist_stream_skip_job == job_t'(tag)) skip[tag] <= 1'b1;
          if (lanes_buffer_max_ready_valid && lanes_buffer_max_ready_job == job_t'(tag)) begin
            coarse_released[tag] <= 1'b1;
          end
          if (hist_buffer_bin_ready_valid && hist_buffer_bin_ready_job == job_t'(tag)) begin
            fine_released[tag] <= 1'b1;
          end
          if (select_buffer_sample_ready_valid && select_buffer_sample_ready_job == job_t'(tag)) begin
            sample_released[tag] <= 1'b1;
          end
        end
      end
    end
  end

  // HEAD OF THE STREAM
  // After a skip the fine sweep is delivered as the sample pass and the sample sweep is dropped.
  logic [OFFSET_W-1:0] head_offset;  // beat of the head burst
  logic head_last_beat;
  logic head_drop;
  logic head_released;
  pass_e head_pass;

  assign head_last_beat = {1'b0, head_offset} == head_entry.beats - 1'b1;
  assign head_drop = cut[head_entry.job] ||
      (skip[head_entry.job] && head_entry.sweep == PASS_SAMPLE);
  assign head_pass = skip[head_entry.job] && head_entry.sweep == PASS_FINE ? PASS_SAMPLE :
      head_entry.sweep;

  always_comb begin
    unique case (head_pass)
      PASS_COARSE: head_released = coarse_released[head_entry.job];
      PASS_FINE:   head_released = fine_released[head_entry.job];
      PASS_SAMPLE: head_released = sample_released[head_entry.job];
      default:     head_released = 1'b1;
    endcase
  end

  // An end marker goes as soon as every burst ahead of it has left. A landed beat is dropped at
  // once or read once released, and a read waits while the landing write holds its bank.
  assign take_marker = marker_due;
  assign take_beat = !marker_due && beat_landed && (head_drop || (head_released && !read_blocked));
  assign read_beat = take_beat && !head_drop;
  assign head_done = take_beat && head_last_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_offset <= '0;
    else if (take_beat) head_offset <= head_last_beat ? '0 : head_offset + 1'b1;
  end

  // CREDITS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_reader_beat_free  <= 1'b0;
      buffer_reader_entry_free <= 1'b0;
    end else begin
      buffer_reader_beat_free  <= take_beat;
      buffer_reader_entry_free <= take_marker || head_done;
    end
  end

  // BANK READ STAGE
  logic drain_valid_s1;
  logic drain_marker_s1;
  job_t drain_job_s1;
  pass_e drain_pass_s1;
  beat_t drain_beat_s1;
  logic drain_first_s1;
  logic drain_last_s1;
  lane_mask_t drain_mask_s1;
  status_t drain_status_s1;
  logic drain_squash_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_valid_s1 <= 1'b0;
    else drain_valid_s1 <= take_marker || read_beat;
  end

  always_ff @(posedge clk) begin
    if (take_marker) begin
      drain_marker_s1 <= 1'b1;
      drain_job_s1 <= marker_job;
      drain_pass_s1 <= PASS_MAX;
      drain_beat_s1 <= '0;
      drain_first_s1 <= 1'b0;
      drain_last_s1 <= 1'b0;
      drain_mask_s1 <= '0;
      drain_status_s1 <= marker_status;
    end else if (read_beat) begin
      drain_marker_s1 <= 1'b0;
      drain_job_s1 <= head_entry.job;
      drain_pass_s1 <= head_pass;
      drain_beat_s1 <= head_entry.first_beat + BEAT_W'(head_offset);
      drain_first_s1 <= head_entry.first_beat == '0 && head_offset == '0;
      drain_last_s1 <= head_entry.last && head_last_beat;
      drain_mask_s1 <= head_entry.last && head_last_beat ? head_entry.last_mask : '1;
      drain_status_s1 <= STATUS_OK;
    end
  end

  // A cut that arrives while a beat is read still stops it here, so no beat of a cut job leaves
  // after the cycle of the cut. A skip needs no such stop: the sample-ready that a sample-sweep
  // beat waits for comes at least six cycles after the skip, whose bit drops those beats first.
  assign drain_squash_s1 = !drain_marker_s1 && cut_now[drain_job_s1];

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffer_lanes_beat_valid <= 1'b0;
    else buffer_lanes_beat_valid <= drain_valid_s1 && !drain_squash_s1;
  end

  always_ff @(posedge clk) begin
    if (drain_valid_s1) begin
      buffer_lanes_beat.end_marker <= drain_marker_s1;
      buffer_lanes_beat.job <= drain_job_s1;
      buffer_lanes_beat.pass <= drain_pass_s1;
      buffer_lanes_beat.beat <= drain_beat_s1;
      buffer_lanes_beat.first <= drain_first_s1;
      buffer_lanes_beat.last <= drain_last_s1;
      buffer_lanes_beat.mask <= drain_mask_s1;
      buffer_lanes_beat.error <= !drain_marker_s1 && read_resp[1];
      buffer_lanes_beat.resp <= drain_marker_s1 ? RESP_OKAY : read_resp;
      buffer_lanes_beat.status <= drain_status_s1;
    end
    if (drain_valid_s1 && !drain_marker_s1) buffer_lanes_beat.data <= read_data;
  end

  // IDLE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_fe_idle <= 1'b1;
    end else begin
      buffer_fe_idle <= bursts_empty && marker_count == '0 && !beat_landed &&
          !reader_buffer_entry_valid && !drain_valid_s1 && !buffer_lanes_beat_valid;
    end
  end

endmodule
