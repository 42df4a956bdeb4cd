// Formal harness of the reader's side of the half-slot ring: allocation, end markers and page reads.
module shr_kvq_reader_ring_formal
  import shr_kvq_pkg::*;
  import shr_kvq_reader_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         record_valid,
    input page_record_t record,
    input logic         record_stopped,
    input logic         free,
    input logic         marker_free,
    input logic         page_req_taken
);

  localparam int unsigned INDEX_W = SLOT_W + 2;
  localparam int unsigned BURST_W = $clog2(HALF_BURSTS);
  localparam int unsigned BURSTS_W = BURST_W + 1;
  localparam int unsigned MARKER_W = $clog2(JOBS + 1) + 1;

  // DESIGN
  logic record_ready;
  logic alloc_valid;
  slot_t alloc_slot;
  slot_entry_t alloc_entry;
  logic page_req_valid;
  id_t page_req_id;
  addr_t page_req_addr;

  /* verilator lint_off PINCONNECTEMPTY */
  shr_kvq_reader_issue u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .record_valid             (record_valid),
      .record_ready             (record_ready),
      .record                   (record),
      .record_stopped           (record_stopped),
      .reader_buffer_alloc_valid(alloc_valid),
      .reader_buffer_alloc_slot (alloc_slot),
      .reader_buffer_alloc      (alloc_entry),
      .quant_reader_free        (free),
      .buffer_reader_marker_free(marker_free),
      .page_req_valid           (page_req_valid),
      .page_req_id              (page_req_id),
      .page_req_addr            (page_req_addr),
      .page_req_taken           (page_req_taken),
      .idle                     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // RING MODEL
  // Half allocations are numbered; slot i mod 8 holds allocation i from its allocation to its
  // release. The last allocation of a half owes its eight bursts. End markers take no slot
  // and are counted from placement to the buffer's release pulse.
  logic alloc_half;
  logic alloc_marker;
  logic [MARKER_W-1:0] markers_held;
  logic half_taken_before;
  logic end_taken_before;
  logic [INDEX_W-1:0] alloc_count;
  logic [INDEX_W-1:0] free_count;
  logic [INDEX_W-1:0] held;
  logic [BURSTS_W-1:0] bursts_owed;
  logic [BURST_W-1:0] next_burst;
  logic [BURSTS_W-1:0] owed_now;
  logic [BURST_W-1:0] burst_now;
  logic [INDEX_W-1:0] allocated_now;
  logic record_waiting;
  page_record_t record_before;
  logic stopped_before;

  assign held = alloc_count - free_count;
  assign alloc_marker = alloc_valid && alloc_entry.kind == HALF_END;
  assign alloc_half = alloc_valid && !alloc_marker;

  // The first burst can be requested in the cycle that the allocation reaches the buffer.
  assign owed_now = alloc_half ? BURSTS_W'(HALF_BURSTS) : bursts_owed;
  assign burst_now = alloc_half ? '0 : next_burst;
  assign allocated_now = alloc_count + INDEX_W'(alloc_half);

  // ENVIRONMENT
  // The quantizer releases held slots only, oldest first, and never the half still being
  // read. The page records hold until taken, and the page-read arbiter takes a request only
  // while it is presented.
  always_comb begin
    if (!rst_n) begin
      assume (!record_valid);
      assume (!free);
      assume (!marker_free);
    end
    if (free) assume (INDEX_W'(allocated_now - free_count) > INDEX_W'(owed_now != '0));
    if (marker_free) assume (markers_held != '0);
    if (record_waiting) assume (record_valid && record == record_before);
    if (page_req_taken) assume (page_req_valid);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count <= '0;
      free_count <= '0;
      bursts_owed <= '0;
      next_burst <= '0;
      record_waiting <= 1'b0;
      markers_held <= '0;
      half_taken_before <= 1'b0;
      end_taken_before <= 1'b0;
    end else begin
      if (alloc_half) alloc_count <= alloc_count + 1'b1;
      markers_held <= markers_held + MARKER_W'(alloc_marker) - MARKER_W'(marker_free);
      half_taken_before <= u_issue.alloc;
      end_taken_before <= record_valid && record_ready && record.is_end;
      if (free) free_count <= free_count + 1'b1;
      record_waiting <= record_valid && !record_ready;
      bursts_owed <= owed_now - BURSTS_W'(page_req_valid && page_req_taken);
      next_burst <= burst_now + BURST_W'(page_req_valid && page_req_taken);
    end
  end

  always_ff @(posedge clk) begin
    record_before  <= record;
    stopped_before <= record_stopped;
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // a slot is allocated in ring order, and only once its last holder has released it
      if (alloc_half) begin
        assert (alloc_slot == alloc_count[SLOT_W-1:0]);
        assert (held < INDEX_W'(HALF_SLOTS));
        assert (bursts_owed == '0);
      end
      assert (held <= INDEX_W'(HALF_SLOTS));

      // the slot count is the halves allocated less those freed, and a marker changes neither
      assert (u_issue.used == INDEX_W'(allocated_now - free_count));
      assert (u_issue.alloc_pointer == allocated_now[SLOT_W-1:0]);

      // one marker for each end record taken, and never more than the buffer's queue holds
      assert (alloc_marker == end_taken_before);
      assert (alloc_half == half_taken_before);
      assert (markers_held + MARKER_W'(alloc_marker) <= MARKER_W'(JOBS));
      assert (u_issue.markers == markers_held[MARKER_W-2:0] + (MARKER_W - 1)'(alloc_marker));

      // a half once allocated requests all eight bursts, whatever stops its job
      assert (page_req_valid == (owed_now != '0));

      // page reads go to the half just allocated, bursts 0 to 7 once each
      if (page_req_valid) begin
        assert (owed_now != '0);
        assert (page_req_id == {1'b0, slot_t'(allocated_now - 1'b1), burst_now});
        assert (allocated_now != free_count);
      end
    end
  end
`endif

endmodule
