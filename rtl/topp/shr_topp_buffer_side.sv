// Side queue of the stream buffer: bursts with a landing and a delivery pointer, and end markers.
module shr_topp_buffer_side
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PUSH
    input logic        push_valid,
    input side_entry_t push_entry,

    // LANDING
    input  logic  land_advance,    // the last beat of the landing burst lands
    output job_t  land_job,
    output beat_t land_first_beat,

    // DELIVERY
    output side_entry_t head_entry,     // oldest burst not yet delivered
    input  logic        head_done,      // its last beat leaves
    output logic        marker_due,     // every burst ahead of the oldest marker has left
    output job_t        marker_job,
    output status_t     marker_status,
    input  logic        marker_done,

    output logic                      bursts_empty,
    output logic [$clog2(JOBS+1)-1:0] marker_count
);

  localparam int unsigned POINTER_W = $clog2(SIDE_ENTRIES);
  localparam logic [POINTER_W-1:0] LAST_ENTRY = POINTER_W'(SIDE_ENTRIES - 1);
  localparam int unsigned MARKER_POINTER_W = $clog2(JOBS);
  localparam int unsigned MARKER_COUNT_W = $clog2(JOBS + 1);

  // Bursts are counted modulo 2^SIDE_COUNT_W, which is more than the queue holds, so a
  // marker's count compares without ambiguity.
  typedef logic [SIDE_COUNT_W-1:0] seq_t;

  typedef struct packed {
    job_t job;
    pass_e sweep;
    logic [BURST_LEN_W-1:0] beats;
    beat_t first_beat;
    logic last;
    lane_mask_t last_mask;
  } burst_t;

  typedef struct packed {
    seq_t    seq;  // bursts pushed ahead of the marker
    job_t    job;
    status_t status;
  } marker_t;

  localparam int unsigned BURST_BITS = $bits(burst_t);

  logic push_burst;
  logic push_marker;

  assign push_burst  = push_valid && !push_entry.end_marker;
  assign push_marker = push_valid && push_entry.end_marker;

  // BURSTS
  burst_t [SIDE_ENTRIES-1:0] bursts;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] land_pointer;
  logic [POINTER_W-1:0] head_pointer;

  always_ff @(posedge clk) begin
    if (push_burst) begin
      bursts[write_pointer] <= '{
          job: push_entry.job,
          sweep: push_entry.sweep,
          beats: push_entry.beats,
          first_beat: push_entry.first_beat,
          last: push_entry.last,
          last_mask: push_entry.last_mask
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      land_pointer  <= '0;
      head_pointer  <= '0;
    end else begin
      if (push_burst) write_pointer <= write_pointer == LAST_ENTRY ? '0 : write_pointer + 1'b1;
      if (land_advance) land_pointer <= land_pointer == LAST_ENTRY ? '0 : land_pointer + 1'b1;
      if (head_done) head_pointer <= head_pointer == LAST_ENTRY ? '0 : head_pointer + 1'b1;
    end
  end

  // READ PORTS
  // Each read is an AND-OR over the entries, so no pointer value reads past the array's end.
  burst_t land_burst;
  burst_t head_burst;

  always_comb begin
    land_burst = '0;
    head_burst = '0;
    for (int entry = 0; entry < SIDE_ENTRIES; entry++) begin
      land_burst |= bursts[entry] & {BURST_BITS{land_pointer == POINTER_W'(entry)}};
      head_burst |= bursts[entry] & {BURST_BITS{head_pointer == POINTER_W'(entry)}};
    end
  end

  assign land_job = land_burst.job;
  assign land_first_beat = land_burst.first_beat;

  always_comb begin
    head_entry = '0;
    head_entry.job = head_burst.job;
    head_entry.sweep = head_burst.sweep;
    head_entry.beats = head_burst.beats;
    head_entry.first_beat = head_burst.first_beat;
    head_entry.last = head_burst.last;
    head_entry.last_mask = head_burst.last_mask;
  end

  // END MARKERS
  // A job's tag returns only after its marker has left, so at most JOBS markers wait.
  marker_t [JOBS-1:0] markers;
  logic [MARKER_POINTER_W-1:0] marker_write;
  logic [MARKER_POINTER_W-1:0] marker_read;
  seq_t bursts_pushed;
  seq_t bursts_done;
  marker_t marker_head;

  always_ff @(posedge clk) begin
    if (push_marker) begin
      markers[marker_write] <= '{
          seq: bursts_pushed,
          job: push_entry.job,
          status: push_entry.status
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_write  <= '0;
      marker_read   <= '0;
      marker_count  <= '0;
      bursts_pushed <= '0;
      bursts_done   <= '0;
    end else begin
      if (push_marker) marker_write <= marker_write + 1'b1;
      if (marker_done) marker_read <= marker_read + 1'b1;
      marker_count <= marker_count + MARKER_COUNT_W'(push_marker) - MARKER_COUNT_W'(marker_done);
      if (push_burst) bursts_pushed <= bursts_pushed + 1'b1;
      if (head_done) bursts_done <= bursts_done + 1'b1;
    end
  end

  // Burst array empty
  assign bursts_empty = bursts_pushed == bursts_done;

  assign marker_head = markers[marker_read];
  assign marker_due = marker_count != '0 && marker_head.seq == bursts_done;
  assign marker_job = marker_head.job;
  assign marker_status = marker_head.status;

endmodule
