// Half-slot allocation in ring order, eight bursts a half, and the end markers beside the ring.
module shr_kvq_reader_issue
  import shr_kvq_pkg::*;
  import shr_kvq_reader_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PAGE RECORDS
    input  logic         record_valid,
    output logic         record_ready,
    input  page_record_t record,
    input  logic         record_stopped, // the record's job was stopped by a read or write error

    // RING
    output logic        reader_buffer_alloc_valid,
    output slot_t       reader_buffer_alloc_slot,
    output slot_entry_t reader_buffer_alloc,
    input  logic        quant_reader_free,
    input  logic        buffer_reader_marker_free,  // an end marker left the buffer's queue

    // PAGE READS
    output logic  page_req_valid,
    output id_t   page_req_id,
    output addr_t page_req_addr,
    input  logic  page_req_taken,

    output logic idle
);

  localparam int unsigned USED_W = SLOT_W + 1;
  localparam int unsigned MARKER_W = $clog2(JOBS + 1);
  localparam int unsigned BURST_W = $clog2(HALF_BURSTS);
  localparam int unsigned BURST_BYTES = BURST_BEATS * BEAT_BYTES;
  localparam int unsigned BURST_SHIFT = $clog2(BURST_BYTES);

  typedef enum logic [1:0] {
    STEP_KEY   = 2'd0,  // next: allocate K of the record, or place its end marker
    STEP_VALUE = 2'd1   // next: allocate V of the record
  } step_e;

  // SLOT RING
  slot_t alloc_pointer;
  logic [USED_W-1:0] used;
  logic slot_room;
  logic alloc;

  assign slot_room = used < USED_W'(HALF_SLOTS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pointer <= '0;
      used <= '0;
    end else begin
      used <= used + USED_W'(alloc) - USED_W'(quant_reader_free);
      if (alloc) alloc_pointer <= alloc_pointer + 1'b1;
    end
  end

  // END MARKERS
  // A marker takes no slot. It waits here while the buffer's queue of JOBS markers is full, as
  // counted from placement to the buffer's release pulse.
  logic [MARKER_W-1:0] markers;
  logic marker_room;
  logic place_marker;

  assign marker_room = markers < MARKER_W'(JOBS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) markers <= '0;
    else markers <= markers + MARKER_W'(place_marker) - MARKER_W'(buffer_reader_marker_free);
  end

  // HALF SEQUENCE
  step_e step;
  logic bursts_active;
  logic [BURST_W-1:0] burst;
  slot_t burst_slot;
  logic [ADDR_W-BURST_SHIFT-1:0] burst_line;  // address of the next burst in 512-byte units
  logic last_burst_taken;
  logic drop;
  slot_entry_t entry;

  assign last_burst_taken = page_req_taken && burst == BURST_W'(HALF_BURSTS - 1);

  // A record of a stopped job is dropped between halves; a half once allocated is read whole.
  // A marker needs no slot, so it can be placed while the half before it is still issuing.
  assign drop = record_valid && !bursts_active && record_stopped && !record.is_end;
  assign alloc = record_valid && !bursts_active && !drop && !record.is_end && slot_room;
  assign place_marker = record_valid && record.is_end && marker_room;
  assign record_ready = drop || place_marker || (alloc && step == STEP_VALUE);

  always_comb begin
    entry = '{
        kind: step == STEP_VALUE ? HALF_VALUE : HALF_KEY,
        job: record.job,
        format: record.format,
        page: record.page,
        last_page: record.last_page,
        tokens: record.tokens,
        src_addr: step == STEP_VALUE ? record.src_base + ADDR_W'(SRC_V_OFFSET) : record.src_base,
        dst_frame: record.dst_base,
        status: STATUS_OK
    };
    if (record.is_end) begin
      entry.kind   = HALF_END;
      entry.status = record.status;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= STEP_KEY;
      bursts_active <= 1'b0;
      burst <= '0;
    end else begin
      if (record_ready) step <= STEP_KEY;
      else if (alloc) step <= STEP_VALUE;
      if (alloc) bursts_active <= 1'b1;
      else if (last_burst_taken) bursts_active <= 1'b0;
      if (page_req_taken) burst <= burst + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      burst_slot <= alloc_pointer;
      burst_line <= entry.src_addr[ADDR_W-1:BURST_SHIFT];
    end else if (page_req_taken) begin
      burst_line <= burst_line + 1'b1;
    end
  end

  assign page_req_valid = bursts_active;
  assign page_req_id = {1'b0, burst_slot, burst};
  assign page_req_addr = {burst_line, BURST_SHIFT'(0)};

  // ALLOCATION TO THE PAGE BUFFER
  // A marker goes out with the slot pointer as it stands; the buffer ignores the slot of a marker.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reader_buffer_alloc_valid <= 1'b0;
    else reader_buffer_alloc_valid <= alloc || place_marker;
  end

  always_ff @(posedge clk) begin
    if (alloc || place_marker) begin
      reader_buffer_alloc_slot <= alloc_pointer;
      reader_buffer_alloc <= entry;
    end
  end

  assign idle = !bursts_active && used == '0 && markers == '0 && !reader_buffer_alloc_valid;

endmodule
