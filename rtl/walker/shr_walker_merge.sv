// Append merge: key row and old summary into a 512-byte buffer, summary write, B responses and done.
module shr_walker_merge
  import shr_pkg::*;
  import shr_fp_pkg::bf16_min;
  import shr_fp_pkg::bf16_max;
#(
    localparam int unsigned FRAME_HI_BITS = ADDR_W - 9
) (
    input logic clk,
    input logic rst_n,

    // APPEND BEATS
    input  logic    beat_valid,
    output logic    beat_ready,
    input  stream_t beat,

    // HAZARD TABLE
    input  logic [JOBS-1:0][FRAME_HI_BITS-1:0] hazard_frame_hi,
    output logic                               clear_valid,
    output job_t                               clear_job,

    // SUMMARY WRITE
    output logic     wr_valid,
    input  logic     wr_ready,
    output wr_beat_t wr,
    input  logic     b_valid,
    input  resp_t    b_resp,

    // DONE
    output logic  done_valid,
    output done_t done
);

  localparam int unsigned LANES = 16;  // channels in each half of a summary beat
  localparam int unsigned HALF_BITS = DATA_W / 2;
  localparam int unsigned BEAT_BITS = $clog2(SUMMARY_BEATS);
  localparam int unsigned SUMMARY_UNITS = SUMMARY_OFFSET / 512;

  typedef logic [LANES-1:0][15:0] half_t;

  logic [SUMMARY_BEATS-1:0][DATA_W-1:0] summary;
  logic sending;
  logic [BEAT_BITS-1:0] send_beat;
  addr_t send_addr;
  job_t send_job;

  logic is_key;
  logic is_summary;
  logic is_end;
  logic start_write;
  logic end_error;
  logic wr_load;
  logic b_queue_full;
  job_t b_job;
  logic [2:0] b_count;
  logic [JOBS-1:0][JOB_W-1:0] b_queue;
  logic [JOB_W-1:0] b_head;
  logic [JOB_W-1:0] b_tail;

  half_t key_low;
  half_t key_high;
  half_t old_min;
  half_t old_max;
  half_t key_low_flushed;
  half_t key_high_flushed;
  half_t new_min;
  half_t new_max;
  logic [BEAT_BITS-1:0] key_beat_low;
  logic [BEAT_BITS-1:0] key_beat_high;

  assign is_key = beat.tag.cls == CLASS_APPEND_KEY;
  assign is_summary = beat.tag.cls == CLASS_APPEND_SUMMARY;
  assign is_end = beat.tag.cls == CLASS_END_APPEND;
  assign b_queue_full = b_count == 3'(JOBS);
  assign b_job = b_queue[b_head];

  // STREAM HANDSHAKE
  // A key or summary beat waits while the buffer drains into the write path. An end marker
  // in error waits one cycle when a B response takes the done report.
  always_comb begin
    beat_ready = 1'b1;
    if ((is_key || is_summary) && sending) beat_ready = 1'b0;
    if (is_end && beat.status == STATUS_OK && (sending || b_queue_full)) beat_ready = 1'b0;
    if (is_end && beat.status != STATUS_OK && b_valid) beat_ready = 1'b0;
  end

  assign start_write = beat_valid && beat_ready && is_end && beat.status == STATUS_OK;
  assign end_error = beat_valid && beat_ready && is_end && beat.status != STATUS_OK;

  // MIN AND MAX PER CHANNEL
  assign key_low = beat.data[HALF_BITS-1:0];
  assign key_high = beat.data[DATA_W-1:HALF_BITS];
  assign old_min = beat.data[HALF_BITS-1:0];
  assign old_max = beat.data[DATA_W-1:HALF_BITS];
  assign key_beat_low = {beat.beat[BEAT_BITS-2:0], 1'b0};
  assign key_beat_high = {beat.beat[BEAT_BITS-2:0], 1'b1};

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      key_low_flushed[lane] = bf16_min(key_low[lane], key_low[lane]);
      key_high_flushed[lane] = bf16_min(key_high[lane], key_high[lane]);
      new_min[lane] = bf16_min(old_min[lane], summary[beat.beat][lane*16+:16]);
      new_max[lane] = bf16_max(old_max[lane], summary[beat.beat][HALF_BITS+lane*16+:16]);
    end
  end

  // Key beat g holds channels 32g to 32g + 31, the channels of summary beats 2g and 2g + 1.
  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready && !beat.error) begin
      if (is_key) begin
        summary[key_beat_low]  <= {key_low_flushed, key_low_flushed};
        summary[key_beat_high] <= {key_high_flushed, key_high_flushed};
      end else if (is_summary) begin
        summary[beat.beat] <= {new_max, new_min};
      end
    end
  end

  // SUMMARY WRITE
  assign wr_load = sending && (!wr_valid || wr_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending   <= 1'b0;
      send_beat <= '0;
      wr_valid  <= 1'b0;
    end else begin
      if (start_write) begin
        sending   <= 1'b1;
        send_beat <= '0;
      end else if (wr_load) begin
        send_beat <= send_beat + BEAT_BITS'(1);
        if (send_beat == BEAT_BITS'(SUMMARY_BEATS - 1)) sending <= 1'b0;
      end
      if (wr_load) wr_valid <= 1'b1;
      else if (wr_valid && wr_ready) wr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) begin
      send_addr <= {hazard_frame_hi[beat.tag.job] + FRAME_HI_BITS'(SUMMARY_UNITS), 9'd0};
      send_job  <= beat.tag.job;
    end
    if (wr_load) begin
      wr.addr <= send_addr;
      wr.len  <= len_t'(SUMMARY_BEATS - 1);
      wr.job  <= send_job;
      wr.last <= send_beat == BEAT_BITS'(SUMMARY_BEATS - 1);
      wr.data <= summary[send_beat];
    end
  end

  // B QUEUE
  // Summary writes share one write ID, so B responses return in write order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_count <= '0;
      b_head  <= '0;
      b_tail  <= '0;
    end else begin
      if (start_write) b_tail <= b_tail + JOB_W'(1);
      if (b_valid) b_head <= b_head + JOB_W'(1);
      b_count <= b_count + 3'(start_write) - 3'(b_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) b_queue[b_tail] <= beat.tag.job;
  end

  // DONE AND HAZARD CLEAR
  always_comb begin
    clear_valid = b_valid || end_error;
    clear_job   = b_valid ? b_job : beat.tag.job;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else begin
      done_valid <= b_valid || end_error;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      done.job <= b_job;
      done.status <= b_resp == RESP_OKAY ? STATUS_OK : write_status(WCLIENT_SUMMARY, b_resp);
    end else if (end_error) begin
      done.job <= beat.tag.job;
      done.status <= beat.status;
    end
  end

endmodule
