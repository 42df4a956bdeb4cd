// Page bitmap of the top-k selector, kept in step with the heap and scanned in page order.
module shr_topk_bitmap
  import shr_pkg::*;
  import shr_topk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,  // a job opens

    input  logic  record_valid,
    input  page_t record_set_page,
    input  logic  record_evict,
    input  page_t record_evict_page,
    output logic  record_busy,
    output logic  record_done,

    input  logic  scan_enable,
    output logic  emit_valid,
    output page_t emit_page,
    input  logic  emit_ready
);

  // Words whose live flag is clear count as zero, so the RAM needs no clearing pass.
  logic [BITMAP_WORDS-1:0] word_live;

  logic ram_enable;
  logic ram_write;
  logic [WORD_W-1:0] ram_address;
  logic [BITMAP_WIDTH-1:0] ram_write_word;
  logic [BITMAP_WIDTH-1:0] ram_read_word;

  // UPDATE RECORD
  // Each heap operation leaves one record: set the new page, then clear the evicted one.
  logic record_pending;
  logic record_clearing;  // working on the evicted page
  logic record_reading;  // RAM read issued last cycle
  page_t set_page;
  logic evict;
  page_t evict_page;

  page_t update_page;  // evict_page while clearing, else set_page
  logic [WORD_W-1:0] update_word;
  logic [BITMAP_WIDTH-1:0] update_mask;
  logic update_direct;
  logic update_read;
  logic update_write;
  logic [BITMAP_WIDTH-1:0] merged_word;
  logic update_step;

  assign update_word = update_page[PAGE_W-1:BIT_W];
  assign update_mask = BITMAP_WIDTH'(1) << update_page[BIT_W-1:0];

  // A set into a word that is not live writes the bit alone; everything else reads first.
  assign update_direct = record_pending && !record_reading && !record_clearing &&
      !word_live[update_word];
  assign update_read = record_pending && !record_reading && !update_direct;
  assign update_write = record_pending && record_reading;
  assign merged_word = record_clearing ? (ram_read_word & ~update_mask) :
      (ram_read_word | update_mask);
  assign update_step = update_direct || update_write;
  assign record_done = update_step && (record_clearing || !evict);
  assign record_busy = record_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pending  <= 1'b0;
      record_clearing <= 1'b0;
      record_reading  <= 1'b0;
    end else begin
      if (record_valid) begin
        record_pending  <= 1'b1;
        record_clearing <= 1'b0;
        record_reading  <= 1'b0;
      end else begin
        if (record_done) record_pending <= 1'b0;
        if (update_step) record_clearing <= !record_done;
        record_reading <= update_read;
      end
    end
  end

  // The page being worked on is kept in a register of its own, the set page first and the evicted
  // page while clearing, so the live-flag select and decode start at a flop.
  always_ff @(posedge clk) begin
    if (record_valid) begin
      set_page <= record_set_page;
      evict <= record_evict;
      evict_page <= record_evict_page;
      update_page <= record_set_page;
    end else if (update_step) begin
      update_page <= record_done ? set_page : evict_page;
    end
  end

  // SCAN
  // A word is fetched once its predecessor has one bit left, and its live flag drops on fetch.
  logic [BITMAP_WIDTH-1:0] scan_word;
  logic [WORD_W-1:0] scan_word_index;
  logic fetch_pending;
  logic [WORD_W-1:0] fetch_index;
  logic any_live;
  logic [WORD_W-1:0] first_live;
  logic [BIT_W-1:0] first_bit;
  logic [BITMAP_WIDTH-1:0] scan_rest;
  logic emit;
  logic fetch;

  always_comb begin
    any_live   = 1'b0;
    first_live = '0;
    for (int word = BITMAP_WORDS - 1; word >= 0; word--) begin
      if (word_live[word]) begin
        any_live   = 1'b1;
        first_live = WORD_W'(word);
      end
    end
  end

  always_comb begin
    first_bit = '0;
    for (int bit_index = BITMAP_WIDTH - 1; bit_index >= 0; bit_index--) begin
      if (scan_word[bit_index]) first_bit = BIT_W'(bit_index);
    end
  end

  assign scan_rest = scan_word & (scan_word - BITMAP_WIDTH'(1));
  assign emit_valid = scan_enable && scan_word != '0;
  assign emit_page = {scan_word_index, first_bit};
  assign emit = emit_valid && emit_ready;
  assign fetch = scan_enable && !fetch_pending && any_live &&
      (scan_word == '0 || (emit && scan_rest == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_pending <= 1'b0;
    end else begin
      fetch_pending <= fetch;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) fetch_index <= first_live;
    if (clear) begin
      scan_word <= '0;
    end else if (fetch_pending) begin
      scan_word <= ram_read_word;
      scan_word_index <= fetch_index;
    end else if (emit) begin
      scan_word <= scan_rest;
    end
  end

  // LIVE FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_live <= '0;
    end else if (clear) begin
      word_live <= '0;
    end else begin
      if (update_direct) word_live[update_word] <= 1'b1;
      if (update_write) word_live[update_word] <= merged_word != '0;
      if (fetch) word_live[first_live] <= 1'b0;
    end
  end

  // BITMAP RAM
  // Updates run in pass 1 and fetches in the scan, so the port never has two users.
  assign ram_enable = update_direct || update_read || update_write || fetch;
  assign ram_write = update_direct || update_write;
  assign ram_address = fetch ? first_live : update_word;
  assign ram_write_word = update_direct ? update_mask : merged_word;

  shr_ram_1p #(
      .WORDS(BITMAP_WORDS),
      .WIDTH(BITMAP_WIDTH)
  ) u_bitmap_ram (
      .clk  (clk),
      .ce   (ram_enable),
      .we   (ram_write),
      .addr (ram_address),
      .wdata(ram_write_word),
      .rdata(ram_read_word)
  );

endmodule
