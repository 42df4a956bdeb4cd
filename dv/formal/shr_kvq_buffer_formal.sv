// Formal harness of the quantizer's page buffer: landing places, half completion and end markers.
module shr_kvq_buffer_formal
  import shr_kvq_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input id_t         rid,
    input data_t       rdata,
    input resp_t       rresp,
    input logic        rlast,
    input logic        rvalid,
    input logic        alloc_valid,
    input slot_t       alloc_slot,
    input slot_entry_t alloc_entry,
    input logic        half_ready,
    input logic        read_valid,
    input slot_t       read_slot,
    input word_t       read_word,
    input slot_t       watch,        // the slot whose beats are followed, held from reset
    input logic        watch_marker  // follow the end marker allocated in this cycle
);

  localparam int unsigned BURST_W = $clog2(HALF_BURSTS);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned COUNT_W = BEAT_W + 1;
  localparam int unsigned TOTAL_W = WORD_W + 1;
  localparam int unsigned SUM_W = TOTAL_W + 1;
  localparam int unsigned LANDING_DELAY = 2;  // R handshake to landing write
  localparam int unsigned MERGE_DELAY = 4;  // landing write to the complete flag
  localparam int unsigned SIDE_W = SLOT_W + 2;  // slot and response beside the maximum
  localparam int unsigned SEQ_W = SLOT_W + 1;
  localparam int unsigned MARKER_POINTER_W = $clog2(JOBS);
  localparam int unsigned MARKER_COUNT_W = $clog2(JOBS + 1);

  // DESIGN
  // The outputs other than the head are left open, so the data path falls out of the proof.
  logic        half_valid;
  half_ready_t half;

  /* verilator lint_off PINCONNECTEMPTY */
  shr_kvq_buffer u_buffer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .m_axi_rid                (rid),
      .m_axi_rdata              (rdata),
      .m_axi_rresp              (rresp),
      .m_axi_rlast              (rlast),
      .m_axi_rvalid             (rvalid),
      .m_axi_rready             (),
      .reader_buffer_alloc_valid(alloc_valid),
      .reader_buffer_alloc_slot (alloc_slot),
      .reader_buffer_alloc      (alloc_entry),
      .buffer_reader_table_valid(),
      .buffer_reader_table      (),
      .buffer_reader_stop_valid (),
      .buffer_reader_stop_job   (),
      .buffer_reader_marker_free(),
      .buffer_fe_desc_valid     (),
      .buffer_fe_desc           (),
      .buffer_fe_err_valid      (),
      .buffer_fe_err            (),
      .buffer_fe_read_beat      (),
      .buffer_fe_idle           (),
      .buffer_quant_half_valid  (half_valid),
      .quant_buffer_half_ready  (half_ready),
      .buffer_quant_half        (half),
      .quant_buffer_read_valid  (read_valid),
      .quant_buffer_read_slot   (read_slot),
      .quant_buffer_read_word   (read_word),
      .buffer_quant_read_valid  (),
      .buffer_quant_read_data   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Landing writes and slot state inside the buffer
  logic write_valid;
  slot_t write_slot;
  word_t write_word;
  logic watch_complete;
  logic [TOTAL_W-1:0] watch_arrived;

  assign write_valid = u_buffer.page_valid_s1;
  assign write_slot = u_buffer.slot_s1;
  assign write_word = u_buffer.place_s1;
  assign watch_complete = u_buffer.complete[watch];
  assign watch_arrived = u_buffer.arrived[watch];

`ifdef FORMAL
  // RESET IN THE FIRST CYCLE ONLY
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb assume (rst_n == started);

  slot_t watch_q;
  always_ff @(posedge clk) watch_q <= watch;
  always_comb if (started) assume (watch == watch_q);

  // RING MODEL
  // open: from allocation to the head transfer; handed: from the head transfer to the next
  // allocation, while the quantizer may drain the slot. End markers take no slot.
  logic [HALF_SLOTS-1:0] open;
  logic [HALF_SLOTS-1:0] handed;
  logic [SLOT_W:0] open_count;
  slot_t alloc_pointer;
  slot_t head_model;
  logic head_transfer;
  logic offer_marker;
  logic half_transfer;
  logic marker_transfer;
  logic alloc_half;
  logic alloc_marker;
  logic [SEQ_W-1:0] alloc_seq_model;  // halves allocated, modulo twice the ring
  logic [SEQ_W-1:0] head_seq_model;  // halves handed over
  logic [MARKER_COUNT_W-1:0] markers_model;
  logic page_beat;
  logic watch_beat;
  logic [BURST_W-1:0] beat_burst;
  slot_t beat_slot;

  assign head_transfer = half_valid && half_ready;
  assign offer_marker = half.entry.kind == HALF_END;
  assign half_transfer = head_transfer && !offer_marker;
  assign marker_transfer = head_transfer && offer_marker;
  assign alloc_marker = alloc_valid && alloc_entry.kind == HALF_END;
  assign alloc_half = alloc_valid && !alloc_marker;
  assign page_beat = rvalid && !rid[ID_W-1];
  assign beat_slot = rid[BURST_W+:SLOT_W];
  assign beat_burst = rid[BURST_W-1:0];
  assign watch_beat = page_beat && beat_slot == watch;

  // WATCHED END MARKER
  // One marker, chosen at its allocation, is followed with the halves allocated ahead of it
  // and the markers queued ahead of it.
  logic watch_placed;
  logic watch_pending;
  logic [SEQ_W-1:0] watch_seq;
  slot_entry_t watch_entry;
  logic [MARKER_COUNT_W-1:0] watch_ahead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_placed  <= 1'b0;
      watch_pending <= 1'b0;
      watch_ahead   <= '0;
    end else begin
      if (watch_marker) begin
        watch_placed  <= 1'b1;
        watch_pending <= 1'b1;
        watch_ahead   <= markers_model - MARKER_COUNT_W'(marker_transfer);
      end else if (watch_pending && marker_transfer) begin
        if (watch_ahead == '0) watch_pending <= 1'b0;
        else watch_ahead <= watch_ahead - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_marker) begin
      watch_seq   <= alloc_seq_model;
      watch_entry <= alloc_entry;
    end
  end

  // BEAT MODEL OF THE WATCHED SLOT
  // Beats of each burst since the allocation, accepted and landed.
  logic [HALF_BURSTS-1:0][COUNT_W-1:0] accepted;
  logic [TOTAL_W-1:0] landed;
  logic [LANDING_DELAY-1:0] beat_history;
  word_t [LANDING_DELAY-1:0] word_history;
  logic [BURST_W-1:0] burst_history;
  logic [MERGE_DELAY-1:0] land_history;
  logic [MERGE_DELAY-1:0] last_history;
  logic complete_before;
  logic watch_write;

  assign watch_write = write_valid && write_slot == watch;

  // ENVIRONMENT
  // The reader allocates free slots in ring order and issues each burst of a half once; the
  // quantizer drains only slots it has taken. Nothing moves in reset.
  always_comb begin
    if (!rst_n) begin
      assume (!rvalid);
      assume (!alloc_valid);
      assume (!read_valid);
    end
    if (alloc_valid) assume (alloc_entry.kind != 2'd3);
    if (alloc_half) begin
      assume (alloc_slot == alloc_pointer);
      assume (!open[alloc_slot]);
    end
    if (alloc_marker) assume (markers_model < MARKER_COUNT_W'(JOBS));
    if (watch_marker) assume (alloc_marker && !watch_placed);
    if (page_beat) assume (open[beat_slot]);
    if (watch_beat) assume (accepted[beat_burst] < COUNT_W'(BURST_BEATS));
    if (read_valid) assume (handed[read_slot]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= '0;
      handed <= '0;
      open_count <= '0;
      alloc_seq_model <= '0;
      head_seq_model <= '0;
      markers_model <= '0;
      alloc_pointer <= '0;
      head_model <= '0;
      accepted <= '0;
      landed <= '0;
      beat_history <= '0;
      land_history <= '0;
      last_history <= '0;
      complete_before <= 1'b0;
    end else begin
      open_count <= open_count + (SLOT_W + 1)'(alloc_half) - (SLOT_W + 1)'(half_transfer);
      markers_model <= markers_model + MARKER_COUNT_W'(alloc_marker) -
          MARKER_COUNT_W'(marker_transfer);
      if (half_transfer) begin
        open[head_model] <= 1'b0;
        handed[head_model] <= 1'b1;
        head_model <= head_model + 1'b1;
        head_seq_model <= head_seq_model + 1'b1;
      end
      if (alloc_half) begin
        open[alloc_slot] <= 1'b1;
        handed[alloc_slot] <= 1'b0;
        alloc_pointer <= alloc_pointer + 1'b1;
        alloc_seq_model <= alloc_seq_model + 1'b1;
      end

      if (watch_beat) accepted[beat_burst] <= accepted[beat_burst] + 1'b1;
      if (watch_write) landed <= landed + 1'b1;
      if (alloc_half && alloc_slot == watch) begin
        accepted <= '0;
        landed   <= '0;
      end
      beat_history <= {beat_history[0], watch_beat};
      land_history <= {land_history[MERGE_DELAY-2:0], watch_write};
      last_history <= {
        last_history[MERGE_DELAY-2:0], watch_write && landed == TOTAL_W'(HALF_WORDS - 1)
      };
      complete_before <= watch_complete && !(alloc_half && alloc_slot == watch);
    end
  end

  always_ff @(posedge clk) begin
    word_history  <= {word_history[0], beat_burst, accepted[beat_burst][BEAT_W-1:0]};
    burst_history <= beat_burst;
  end

  // Landings still in the merge pipeline, and accepted beats not yet landed
  logic [TOTAL_W-1:0] merging;
  logic [  SUM_W-1:0] landing;
  logic [  SUM_W-1:0] accepted_sum;

  always_comb begin
    merging = '0;
    landing = '0;
    accepted_sum = '0;
    for (int stage = 0; stage < MERGE_DELAY - 1; stage++) begin
      merging = merging + TOTAL_W'(land_history[stage]);
    end
    for (int stage = 0; stage < LANDING_DELAY; stage++) begin
      landing = landing + SUM_W'(beat_history[stage]);
    end
    for (int burst = 0; burst < HALF_BURSTS; burst++) begin
      accepted_sum = accepted_sum + SUM_W'(accepted[burst]);
    end
  end

  // PROPERTIES
  always_comb begin
    if (started) begin
      // every accepted beat of the slot lands once, two cycles later, at burst x 8 + its beat
      // count, and no other write lands in it
      assert (watch_write == beat_history[LANDING_DELAY-1]);
      if (watch_write) begin
        assert (write_word == word_history[LANDING_DELAY-1]);
        assert (open[watch]);
        assert (landed < TOTAL_W'(HALF_WORDS));
      end

      // the half completes exactly four cycles after its 64th landing and at no other time
      assert ((watch_complete && !complete_before) == last_history[MERGE_DELAY-1]);

      // the head is offered in ring order, allocated and complete, with every word landed
      if (half_valid && !offer_marker) begin
        assert (half.slot == head_model);
        assert (open[head_model] && u_buffer.complete[head_model]);
      end
      if (half_valid && !offer_marker && half.slot == watch) begin
        assert (landed == TOTAL_W'(HALF_WORDS));
      end

      // the buffer's ring and counts agree with the model, so the slots held are the halves
      // allocated less those handed over, whatever the markers do
      assert (u_buffer.head == head_model);
      assert (u_buffer.allocated == open);
      assert (open_count <= (SLOT_W + 1)'(HALF_SLOTS));
      assert (slot_t'(alloc_pointer - head_model) == slot_t'(open_count));
      assert (u_buffer.head_seq == head_seq_model && u_buffer.alloc_seq == alloc_seq_model);
      assert (SEQ_W'(alloc_seq_model - head_seq_model) == SEQ_W'(open_count));
      assert (head_seq_model[SLOT_W-1:0] == head_model);
      for (int slot = 0; slot < HALF_SLOTS; slot++) begin
        assert (open[slot] == (slot_t'(slot_t'(slot) - head_model) < open_count));
        assert (!(open[slot] && handed[slot]));
      end
      assert (landed <= TOTAL_W'(HALF_WORDS));
      assert (watch_arrived == landed - merging);
      assert (accepted_sum == SUM_W'(landed) + landing);

      // the marker queue holds every marker placed and not handed over, never more than JOBS
      assert (u_buffer.marker_count == markers_model);
      assert (markers_model <= MARKER_COUNT_W'(JOBS));
      assert (MARKER_POINTER_W'(u_buffer.marker_write - u_buffer.marker_read) ==
          MARKER_POINTER_W'(markers_model));
      for (int slot = 0; slot < HALF_SLOTS; slot++) begin
        if (open[slot]) assert (u_buffer.entries[slot].kind inside {HALF_KEY, HALF_VALUE});
      end

      // every queued marker waits for halves allocated, never for one handed over, markers
      // are queued in ring order, and those ahead of the watched marker wait for no half after it
      for (int index = 0; index < JOBS; index++) begin
        if (MARKER_COUNT_W'(index) < markers_model) begin
          assert (SEQ_W'(u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + index)].seq -
              head_seq_model) <= SEQ_W'(alloc_seq_model - head_seq_model));
        end
        if (MARKER_COUNT_W'(index + 1) < markers_model) begin
          assert (SEQ_W'(u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + index)].seq -
              head_seq_model) <= SEQ_W'(
              u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + index + 1)].seq -
              head_seq_model));
        end
        if (watch_pending && MARKER_COUNT_W'(index) < watch_ahead) begin
          assert (SEQ_W'(u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + index)].seq -
              head_seq_model) <= SEQ_W'(watch_seq - head_seq_model));
        end
      end

      // the offer at the head is the oldest marker exactly when every half allocated ahead of
      // it has been handed over, and a half otherwise
      if (half_valid) assert (u_buffer.offer_marker == offer_marker);
      if (half_valid && offer_marker) begin
        assert (markers_model != '0);
        assert (u_buffer.markers[u_buffer.marker_read].seq == head_seq_model);
        assert (half.entry.job == u_buffer.markers[u_buffer.marker_read].job);
        assert (half.entry.page == u_buffer.markers[u_buffer.marker_read].page);
        assert (half.entry.status == u_buffer.markers[u_buffer.marker_read].status);
      end
      if (half_valid && !offer_marker && markers_model != '0) begin
        assert (u_buffer.markers[u_buffer.marker_read].seq != head_seq_model);
      end

      // the watched marker leaves with its own fields, after every half allocated ahead of
      // it and every marker queued ahead of it, and ahead of every half allocated after it
      if (watch_pending) begin
        assert (watch_ahead < markers_model);
        assert (SEQ_W'(watch_seq - head_seq_model) <= SEQ_W'(alloc_seq_model - head_seq_model));
        assert (u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + watch_ahead)].seq ==
            watch_seq);
        assert (u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + watch_ahead)].job ==
            watch_entry.job);
        assert (u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + watch_ahead)].page ==
            watch_entry.page);
        assert (u_buffer.markers[MARKER_POINTER_W'(u_buffer.marker_read + watch_ahead)].status ==
            watch_entry.status);
      end
      if (half_valid && offer_marker && watch_pending && watch_ahead == '0) begin
        assert (head_seq_model == watch_seq);
        assert (half.entry.job == watch_entry.job && half.entry.page == watch_entry.page &&
            half.entry.status == watch_entry.status);
      end
      if (half_valid && watch_pending && watch_ahead == '0 && head_seq_model == watch_seq) begin
        assert (offer_marker);
      end
      if (open[watch]) begin
        assert (watch_complete == (watch_arrived == TOTAL_W'(HALF_WORDS)));
      end
      if (!open[watch] && !handed[watch]) begin
        assert (landed == '0 && accepted_sum == '0);
      end
      if (handed[watch]) assert (landed == TOTAL_W'(HALF_WORDS));

      // the buffer's pipeline agrees with the histories
      assert ((u_buffer.page_beat_s0 && u_buffer.slot_s0 == watch) == beat_history[0]);
      if (beat_history[0]) assert (u_buffer.burst_s0 == burst_history);
      assert ((u_buffer.u_max.valid_s1 && u_buffer.u_max.side_s1[SIDE_W-1-:SLOT_W] == watch) ==
          land_history[0]);
      assert ((u_buffer.u_max.valid_s2 && u_buffer.u_max.side_s2[SIDE_W-1-:SLOT_W] == watch) ==
          land_history[1]);
      assert ((u_buffer.u_max.valid_s3 && u_buffer.u_max.side_s3[SIDE_W-1-:SLOT_W] == watch) ==
          land_history[2]);
      for (int burst = 0; burst < HALF_BURSTS; burst++) begin
        assert (accepted[burst] <= COUNT_W'(BURST_BEATS));
        assert (u_buffer.beat_count[{watch, BURST_W'(burst)}] == BEAT_W'(accepted[burst] -
            COUNT_W'(beat_history[0] && burst_history == BURST_W'(burst))));
      end
    end
  end
`endif

endmodule
