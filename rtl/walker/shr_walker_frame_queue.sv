// Pass-2 frame queue: selected pages from block-table lookahead until their V bursts are issued.
module shr_walker_frame_queue
  import shr_pkg::*;
#(
    parameter int unsigned SLOTS = 8,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS),
    localparam int unsigned PTR_BITS = SLOT_BITS + 1,
    localparam int unsigned FRAME_HI_BITS = ADDR_W - 9
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // ALLOCATION
    input  logic        alloc_valid,
    input  page_t       alloc_page,
    input  logic        alloc_last,
    input  logic  [4:0] alloc_tokens,
    input  logic        alloc_new_line,  // this page issues its block-table read
    output logic        space,

    // BLOCK-TABLE BEATS
    input logic  beat_valid,
    input data_t beat_data,

    // FRAME ADDRESS CONVERSION
    output logic                     conv_valid,
    input  logic                     conv_ready,
    output logic [             31:0] conv_frame,
    output logic [    SLOT_BITS-1:0] conv_slot,
    input  logic                     wb_valid,
    input  logic [    SLOT_BITS-1:0] wb_slot,
    input  logic [FRAME_HI_BITS-1:0] wb_frame_hi,
    input  logic                     wb_fault,

    // K SIDE
    output logic                      key_valid,
    output logic  [FRAME_HI_BITS-1:0] key_frame_hi,
    output logic                      key_fault,
    output page_t                     key_page,
    output logic                      key_last,
    output logic  [              4:0] key_tokens,
    input  logic                      key_done,

    // V SIDE
    output logic  [FRAME_HI_BITS-1:0] value_frame_hi,
    output page_t                     value_page,
    output logic                      value_last,
    output logic  [              4:0] value_tokens,
    input  logic                      value_done,
    output logic  [     PTR_BITS-1:0] key_lead         // pages with K issued and V not
);

  localparam int unsigned SEQ_BITS = PTR_BITS + 1;
  localparam int unsigned ENTRY_BITS = 32;
  localparam int unsigned ENTRY_SELECT_BITS = 4;

  typedef logic [SEQ_BITS-1:0] seq_t;

  typedef struct packed {
    logic [FRAME_HI_BITS-1:0] frame_hi;
    logic                     fault;
    page_t                    page;
    logic                     last;
    logic [4:0]               tokens;
  } head_t;

  // ENTRIES
  page_t [SLOTS-1:0] entry_page;
  logic [SLOTS-1:0] entry_last;
  logic [SLOTS-1:0][4:0] entry_tokens;
  seq_t [SLOTS-1:0] entry_line_seq;
  logic [SLOTS-1:0][31:0] entry_frame;
  logic [SLOTS-1:0][FRAME_HI_BITS-1:0] entry_frame_hi;
  logic [SLOTS-1:0] entry_fault;
  logic [SLOTS-1:0] entry_pending;  // waiting for its block-table beat
  logic [SLOTS-1:0] entry_converted;

  logic [PTR_BITS-1:0] alloc_ptr;
  logic [PTR_BITS-1:0] conv_ptr;
  logic [PTR_BITS-1:0] key_ptr;
  logic [PTR_BITS-1:0] value_ptr;
  seq_t issue_seq;
  seq_t arrive_seq;
  data_t line;  // last block-table beat to arrive

  logic [SLOT_BITS-1:0] alloc_slot;
  logic [SLOT_BITS-1:0] key_slot;
  logic [SLOT_BITS-1:0] value_slot;
  seq_t alloc_line_seq;
  logic alloc_from_beat;
  logic alloc_from_line;
  logic conv_take;
  logic [PTR_BITS-1:0] used;
  logic [PTR_BITS-1:0] key_ptr_plus;
  logic [SLOT_BITS-1:0] value_slot_plus;
  logic [SLOTS-1:0] converted_next;
  logic key_valid_stay;
  logic key_valid_move;
  head_t key_head;
  // The V side does not read the fault bit.
  /* verilator lint_off UNUSEDSIGNAL */
  head_t value_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic head_load;

  function automatic logic [ENTRY_BITS-1:0] entry_of(input data_t data,
                                                     input logic [ENTRY_SELECT_BITS-1:0] select);
    return data[select*ENTRY_BITS+:ENTRY_BITS];
  endfunction

  assign alloc_slot = alloc_ptr[SLOT_BITS-1:0];
  assign conv_slot = conv_ptr[SLOT_BITS-1:0];
  assign key_slot = key_ptr[SLOT_BITS-1:0];
  assign value_slot = value_ptr[SLOT_BITS-1:0];
  assign used = alloc_ptr - value_ptr;
  assign space = used != PTR_BITS'(SLOTS);

  // A page on the line just read takes the line's beat if it arrives now or has arrived
  assign alloc_line_seq = alloc_new_line ? issue_seq : issue_seq - seq_t'(1);
  assign alloc_from_beat = !alloc_new_line && beat_valid && arrive_seq == alloc_line_seq;
  assign alloc_from_line = !alloc_new_line && arrive_seq == issue_seq;

  // CONVERSION ORDER
  assign conv_valid = conv_ptr != alloc_ptr && !entry_pending[conv_slot];
  assign conv_frame = entry_frame[conv_slot];
  assign conv_take = conv_valid && conv_ready;

  // OUTPUT ENTRIES
  // The K and V sides read registered copies of their head entries, and key_valid and key_lead
  // are registered too, so the read request does not wait on a slot select. A copy reloads on
  // every conversion write and when its pointer moves, with a write to its new slot folded in.
  // Allocation needs no reload: a slot is allocated before its conversion, and it can be at the
  // K pointer, or just after it, only while the K side is empty.
  function automatic head_t head_after(input logic [SLOT_BITS-1:0] slot);
    head_t head;
    head.frame_hi = entry_frame_hi[slot];
    head.fault = entry_fault[slot];
    head.page = entry_page[slot];
    head.last = entry_last[slot];
    head.tokens = entry_tokens[slot];
    if (wb_valid && wb_slot == slot) begin
      head.frame_hi = wb_frame_hi;
      head.fault = wb_fault;
    end
    return head;
  endfunction

  assign key_ptr_plus = key_ptr + PTR_BITS'(1);
  assign value_slot_plus = value_slot + SLOT_BITS'(1);

  always_comb begin
    converted_next = entry_converted;
    if (wb_valid) converted_next[wb_slot] = 1'b1;
  end

  assign key_valid_stay = key_ptr != alloc_ptr && converted_next[key_slot];
  assign key_valid_move = key_ptr_plus != alloc_ptr && converted_next[key_ptr_plus[SLOT_BITS-1:0]];
  assign head_load = wb_valid || key_done || value_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
      key_lead  <= '0;
    end else if (clear) begin
      key_valid <= 1'b0;
      key_lead  <= '0;
    end else begin
      key_valid <= key_done ? key_valid_move : key_valid_stay;
      if (key_done != value_done)
        key_lead <= key_done ? key_lead + PTR_BITS'(1) : key_lead - PTR_BITS'(1);
    end
  end

  // A copy is stale after a clear until its slot is converted.
  always_ff @(posedge clk) begin
    if (head_load) begin
      key_head   <= key_done ? head_after(key_ptr_plus[SLOT_BITS-1:0]) : head_after(key_slot);
      value_head <= value_done ? head_after(value_slot_plus) : head_after(value_slot);
    end
  end

  assign key_frame_hi = key_head.frame_hi;
  assign key_fault = key_head.fault;
  assign key_page = key_head.page;
  assign key_last = key_head.last;
  assign key_tokens = key_head.tokens;
  assign value_frame_hi = value_head.frame_hi;
  assign value_page = value_head.page;
  assign value_last = value_head.last;
  assign value_tokens = value_head.tokens;

  // POINTERS AND FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      conv_ptr <= '0;
      key_ptr <= '0;
      value_ptr <= '0;
      issue_seq <= '0;
      arrive_seq <= '0;
      entry_pending <= '0;
      entry_converted <= '0;
    end else if (clear) begin
      alloc_ptr <= '0;
      conv_ptr <= '0;
      key_ptr <= '0;
      value_ptr <= '0;
      issue_seq <= '0;
      arrive_seq <= '0;
      entry_pending <= '0;
      entry_converted <= '0;
    end else begin
      if (beat_valid) begin
        arrive_seq <= arrive_seq + seq_t'(1);
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (entry_pending[slot] && entry_line_seq[slot] == arrive_seq) begin
            entry_pending[slot] <= 1'b0;
          end
        end
      end
      if (wb_valid) entry_converted[wb_slot] <= 1'b1;
      if (alloc_valid) begin
        alloc_ptr <= alloc_ptr + PTR_BITS'(1);
        entry_converted[alloc_slot] <= 1'b0;
        entry_pending[alloc_slot] <= !(alloc_from_beat || alloc_from_line);
        if (alloc_new_line) issue_seq <= issue_seq + seq_t'(1);
      end
      if (conv_take) conv_ptr <= conv_ptr + PTR_BITS'(1);
      if (key_done) key_ptr <= key_ptr + PTR_BITS'(1);
      if (value_done) value_ptr <= value_ptr + PTR_BITS'(1);
    end
  end

  // ENTRY DATA
  always_ff @(posedge clk) begin
    if (beat_valid) begin
      line <= beat_data;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (entry_pending[slot] && entry_line_seq[slot] == arrive_seq) begin
          entry_frame[slot] <= entry_of(beat_data, entry_page[slot][ENTRY_SELECT_BITS-1:0]);
        end
      end
    end
    if (wb_valid) begin
      entry_frame_hi[wb_slot] <= wb_frame_hi;
      entry_fault[wb_slot] <= wb_fault;
    end
    if (alloc_valid) begin
      entry_page[alloc_slot] <= alloc_page;
      entry_last[alloc_slot] <= alloc_last;
      entry_tokens[alloc_slot] <= alloc_tokens;
      entry_line_seq[alloc_slot] <= alloc_line_seq;
      if (alloc_from_beat)
        entry_frame[alloc_slot] <= entry_of(beat_data, alloc_page[ENTRY_SELECT_BITS-1:0]);
      else if (alloc_from_line)
        entry_frame[alloc_slot] <= entry_of(line, alloc_page[ENTRY_SELECT_BITS-1:0]);
    end
  end

endmodule
