// Formal harness of the reader's side of the half-slot ring: allocation and page reads.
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
    input logic         page_req_taken
);

  localparam int unsigned INDEX_W = SLOT_W + 2;
  localparam int unsigned BURST_W = $clog2(HALF_BURSTS);
  localparam int unsigned BURSTS_W = BURST_W + 1;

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
  // Allocations are numbered; slot i mod 8 holds allocation i from its allocation to its
  // release. The last allocation of a half owes its eight bursts.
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

  // The first burst can be requested in the cycle that the allocation reaches the buffer.
  assign owed_now = alloc_valid ? (alloc_entry.kind == HALF_END ? '0 : BURSTS_W'(HALF_BURSTS)) :
      bursts_owed;
  assign burst_now = alloc_valid ? '0 : next_burst;
  assign allocated_now = alloc_count + INDEX_W'(alloc_valid);

  // ENVIRONMENT
  // The quantizer releases held slots only, oldest first, and never the half still being
  // read. The page records hold until taken, and the page-read arbiter takes a request only
  // while it is presented.
  always_comb begin
    if (!rst_n) begin
      assume (!record_valid);
      assume (!free);
    end
    if (free) assume (INDEX_W'(allocated_now - free_count) > INDEX_W'(owed_now != '0));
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
    end else begin
      if (alloc_valid) alloc_count <= alloc_count + 1'b1;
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
      if (alloc_valid) begin
        assert (alloc_slot == alloc_count[SLOT_W-1:0]);
        assert (held < INDEX_W'(HALF_SLOTS));
        assert (bursts_owed == '0);
      end
      assert (held <= INDEX_W'(HALF_SLOTS));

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
