// Formal harness of the quantizer's side of the half-slot ring: drains and slot releases.
module shr_kvq_quant_ring_formal
  import shr_kvq_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        half_valid,
    input half_ready_t half,
    input data_t       read_data,
    input logic        header_ready,
    input logic        beat_ready
);

  localparam int unsigned INDEX_W = SLOT_W + 2;

  // DESIGN
  logic half_ready;
  logic read_valid;
  slot_t read_slot;
  word_t read_word;
  logic [BUFFER_READ_LATENCY-1:0] read_history;
  logic free;

  /* verilator lint_off PINCONNECTEMPTY */
  shr_kvq_quant u_quant (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .buffer_quant_half_valid  (half_valid),
      .quant_buffer_half_ready  (half_ready),
      .buffer_quant_half        (half),
      .quant_buffer_read_valid  (read_valid),
      .quant_buffer_read_slot   (read_slot),
      .quant_buffer_read_word   (read_word),
      .buffer_quant_read_valid  (read_history[BUFFER_READ_LATENCY-1]),
      .buffer_quant_read_data   (read_data),
      .quant_reader_free        (free),
      .quant_writer_header_valid(),
      .writer_quant_header_ready(header_ready),
      .quant_writer_header      (),
      .quant_writer_beat_valid  (),
      .writer_quant_beat_ready  (beat_ready),
      .quant_writer_beat        (),
      .quant_fe_idle            ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The page buffer returns every drain read two cycles later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_history <= '0;
    else read_history <= {read_history[BUFFER_READ_LATENCY-2:0], read_valid};
  end

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  // RING MODEL
  // Halves are numbered as the quantizer takes them; slot i mod 8 holds half i. A half is
  // held from its take to its release. End markers come between halves and hold no slot.
  logic [INDEX_W-1:0] take_count;
  logic [INDEX_W-1:0] free_count;
  logic [INDEX_W-1:0] held;
  logic take;
  logic take_half;
  logic offer_is_marker;
  logic offer_waiting;
  half_ready_t offer_before;
  slot_t free_slot;
  logic next_holds_slot;

  assign take = half_valid && half_ready;
  assign offer_is_marker = half.entry.kind == HALF_END;
  assign take_half = take && !offer_is_marker;
  assign held = take_count - free_count;
  assign free_slot = free_count[SLOT_W-1:0];
  assign next_holds_slot = u_quant.next_valid && u_quant.next_half.half.entry.kind != HALF_END;

  // ENVIRONMENT
  // The buffer offers the slots in ring order and holds an offer until it is taken. It can
  // offer a slot only once the reader has allocated it again, after its release.
  always_comb begin
    if (!rst_n) assume (!half_valid);
    if (half_valid) assume (half.entry.kind != 2'd3);
    if (half_valid && !offer_is_marker) begin
      assume (half.slot == take_count[SLOT_W-1:0]);
      assume (held < INDEX_W'(HALF_SLOTS));
    end
    if (offer_waiting) assume (half_valid && half == offer_before);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_count <= '0;
      free_count <= '0;
      offer_waiting <= 1'b0;
    end else begin
      if (take_half) take_count <= take_count + 1'b1;
      if (free) free_count <= free_count + 1'b1;
      offer_waiting <= half_valid && !half_ready;
    end
  end

  always_ff @(posedge clk) offer_before <= half;

  // Items in the drain pipeline that end their half: a half not written or the last word. An
  // end marker ends no half.
  logic last_s0;
  logic [BUFFER_READ_LATENCY-1:0] last_delay;
  logic [BUFFER_READ_LATENCY-1:0] last_history;
  logic marker_arrived;

  assign last_s0 = u_quant.item_valid_s0 && (u_quant.item_s0.kind == 2'd1 ||
      (u_quant.item_s0.kind == 2'd0 && u_quant.item_s0.word == WORD_W'(HALF_WORDS - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) marker_arrived <= 1'b0;
    else marker_arrived <= u_quant.arrive_valid && u_quant.arrive_item.kind == 2'd2;
  end

  always_ff @(posedge clk) last_history <= {last_history[BUFFER_READ_LATENCY-2:0], last_s0};

  for (genvar stage = 0; stage < BUFFER_READ_LATENCY; stage++) begin : g_last
    assign last_delay[stage] = u_quant.u_read_delay.valid_q[stage] && last_history[stage];
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // a release names a held slot, the oldest
      if (free) assert (held != '0);

      // every drain read is of a held slot, so never of one released or not yet taken
      if (read_valid) assert (INDEX_W'(slot_t'(read_slot - free_slot)) < held);

      assert (held <= INDEX_W'(HALF_SLOTS));

      // every held half is waiting, draining, or has its last item on the way to its release
      if (half_ready) assert (!u_quant.next_valid);
      assert (held == INDEX_W'(next_holds_slot) + INDEX_W'(u_quant.drain_active) +
          INDEX_W'(last_s0) + INDEX_W'(last_delay[0]) + INDEX_W'(last_delay[1]) + INDEX_W'(free));
      if (next_holds_slot) begin
        assert (u_quant.next_half.half.slot == slot_t'(take_count - 1'b1));
      end
      if (u_quant.drain_active) begin
        assert (u_quant.drain_slot == slot_t'(take_count - 1'b1 - INDEX_W'(next_holds_slot)));
      end
      assert (read_valid == (u_quant.item_valid_s0 && u_quant.item_s0.kind == 2'd0));
      if (read_valid) begin
        assert (read_word == u_quant.item_s0.word);
        assert (read_slot == slot_t'(take_count - 1'b1 - INDEX_W'(next_holds_slot) -
            INDEX_W'(last_s0 && u_quant.drain_active)));
      end

      // an end marker frees no slot, and is never drained
      if (marker_arrived) assert (!free);
      if (u_quant.drain_active) assert (u_quant.drain_header.kind != 2'd3);
      if (u_quant.drain_active && u_quant.item_valid_s0 && !last_s0) begin
        assert (u_quant.item_s0.kind == 2'd0 && u_quant.item_s0.word + 1'b1 == u_quant.drain_word);
      end
      assert (u_quant.item_valid_s0 == u_quant.u_read_delay.in_valid);
    end
  end
`endif

endmodule
