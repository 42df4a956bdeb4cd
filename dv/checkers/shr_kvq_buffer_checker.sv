// Assertions on the quantizer's page buffer: routing, landing, completion, head, markers and drain.
module shr_kvq_buffer_checker
  import shr_kvq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input id_t   m_axi_rid,
    input data_t m_axi_rdata,
    input resp_t m_axi_rresp,
    input logic  m_axi_rvalid,
    input logic  m_axi_rready,

    input logic        reader_buffer_alloc_valid,
    input slot_t       reader_buffer_alloc_slot,
    input slot_entry_t reader_buffer_alloc,
    input logic        buffer_reader_table_valid,
    input logic        buffer_reader_stop_valid,
    input job_t        buffer_reader_stop_job,
    input logic        buffer_reader_marker_free,
    input logic        buffer_fe_desc_valid,
    input logic        buffer_fe_err_valid,
    input err_event_t  buffer_fe_err,
    input logic        buffer_fe_read_beat,
    input logic        buffer_fe_idle,

    input logic        buffer_quant_half_valid,
    input logic        quant_buffer_half_ready,
    input half_ready_t buffer_quant_half,
    input logic        quant_buffer_read_valid,
    input slot_t       quant_buffer_read_slot,
    input logic        buffer_quant_read_valid,

    // Landing writes and chip enables inside the unit
    input logic                       write_valid,
    input slot_t                      write_slot,
    input word_t                      write_word,
    input logic  [    HALF_SLOTS-1:0] slot_enable,
    input logic  [    HALF_SLOTS-1:0] complete,
    input logic  [    HALF_SLOTS-1:0] allocated_slots,
    input logic  [$clog2(JOBS+1)-1:0] marker_count
);

  localparam int unsigned PAGE_IDS = HALF_SLOTS * HALF_BURSTS;
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned BURST_W = $clog2(HALF_BURSTS);
  localparam int unsigned LANDING_DELAY = 2;  // R handshake to landing write
  localparam int unsigned MERGE_DELAY = 4;  // landing write to the complete flag
  localparam int unsigned MAG_W = 15;
  localparam int unsigned MARKER_MODEL = 2 * JOBS;  // room to see an overflow

  // Properties start two edges after reset, so that every helper flop holds a real cycle.
  // Each is one expression on the clock edge, the form the proof tool reads.
  logic warm;
  logic armed;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      warm  <= 1'b0;
      armed <= 1'b0;
    end else begin
      warm  <= 1'b1;
      armed <= warm;
    end

  logic  r_accept;
  logic  page_beat;
  slot_t beat_slot;
  logic  head_transfer;
  logic  offer_is_marker;
  logic  half_transfer;
  logic  marker_transfer;
  logic  alloc_marker;
  logic  alloc_half;

  assign r_accept = m_axi_rvalid && m_axi_rready;
  assign page_beat = r_accept && !m_axi_rid[ID_W-1];
  assign beat_slot = m_axi_rid[BURST_W+:SLOT_W];
  assign head_transfer = buffer_quant_half_valid && quant_buffer_half_ready;
  assign offer_is_marker = buffer_quant_half.entry.kind == HALF_END;
  assign half_transfer = head_transfer && !offer_is_marker;
  assign marker_transfer = head_transfer && offer_is_marker;
  assign alloc_marker = reader_buffer_alloc_valid && reader_buffer_alloc.kind == HALF_END;
  assign alloc_half = reader_buffer_alloc_valid && !alloc_marker;

  // R CHANNEL AND ROUTING
  logic desc_accepted;  // descriptor beats go to the front end a cycle after the handshake
  logic [LANDING_DELAY-1:0] table_history;
  logic [LANDING_DELAY-1:0] error_history;
  logic [LANDING_DELAY-1:0] decerr_history;
  logic accept_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_accepted  <= 1'b0;
      table_history  <= '0;
      error_history  <= '0;
      decerr_history <= '0;
      accept_history <= 1'b0;
    end else begin
      desc_accepted  <= r_accept && m_axi_rid == ID_DESCRIPTOR;
      table_history  <= {table_history[0], r_accept && m_axi_rid == ID_TABLE};
      error_history  <= {error_history[0], page_beat && m_axi_rresp[1]};
      decerr_history <= {decerr_history[0], m_axi_rresp == RESP_DECERR};
      accept_history <= r_accept;
    end
  end

  a_rready_out_of_reset :
  assert property (@(posedge clk) !rst_n || !armed || (m_axi_rready))
  else $error("rready low out of reset");

  a_read_beat_pulse :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_fe_read_beat == accept_history))
  else $error("read-beat pulse does not follow the R handshake");

  a_desc_route :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_fe_desc_valid == desc_accepted))
  else $error("descriptor beat not routed to the front end");

  a_table_route :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_reader_table_valid == table_history[LANDING_DELAY-1]))
  else $error("block-table beat not routed to the reader");

  a_stop_on_error :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_reader_stop_valid == error_history[LANDING_DELAY-1]))
  else $error("stop pulse does not follow a failing page beat");

  a_error_event :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_fe_err_valid == error_history[LANDING_DELAY-1] &&
      (!buffer_fe_err_valid || (!buffer_fe_err.write &&
      buffer_fe_err.resp[1] && (buffer_fe_err.resp == RESP_DECERR) ==
      decerr_history[LANDING_DELAY-1]))))
  else $error("read error event missing or with the wrong response");

  // SLOT OWNERSHIP
  // allocated: from the reader's allocation to the head transfer; handed: from the head
  // transfer to the next allocation, while the quantizer drains the slot. End markers take no
  // slot.
  logic [HALF_SLOTS-1:0] allocated;
  logic [HALF_SLOTS-1:0] handed;
  slot_t head;
  slot_entry_t [HALF_SLOTS-1:0] entries;
  int halves_allocated;
  int halves_handed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      handed <= '0;
      head <= '0;
      halves_allocated <= 0;
      halves_handed <= 0;
    end else begin
      if (half_transfer) begin
        allocated[buffer_quant_half.slot] <= 1'b0;
        handed[buffer_quant_half.slot] <= 1'b1;
        head <= head + 1'b1;
        halves_handed <= halves_handed + 1;
      end
      if (alloc_half) begin
        allocated[reader_buffer_alloc_slot] <= 1'b1;
        handed[reader_buffer_alloc_slot] <= 1'b0;
        halves_allocated <= halves_allocated + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_half) entries[reader_buffer_alloc_slot] <= reader_buffer_alloc;
  end

  a_alloc_free_slot :
  assert property (@(posedge clk) !rst_n || !armed || (!alloc_half || !allocated[reader_buffer_alloc_slot]))
  else $error("slot %0d allocated again before its head transfer", reader_buffer_alloc_slot);

  a_slot_count :
  assert property (@(posedge clk) !rst_n || !armed || ($countones(
      allocated_slots
  ) == halves_allocated - halves_handed && allocated_slots == allocated))
  else
    $error(
        "%0d slots held, not %0d halves allocated minus %0d handed",
        $countones(
            allocated_slots
        ),
        halves_allocated,
        halves_handed
    );

  // END MARKERS
  // Each marker is queued here with the count of halves allocated ahead of it. It must leave
  // in allocation order, exactly when every one of those halves has been handed over, and
  // ahead of any later half.
  slot_entry_t [MARKER_MODEL-1:0] marker_entries;
  int marker_seq[MARKER_MODEL];
  int markers_placed;
  int markers_passed;
  int marker_head;
  logic marker_due;
  logic marker_transfer_before;

  assign marker_head = markers_passed % MARKER_MODEL;
  assign marker_due  = markers_placed > markers_passed && marker_seq[marker_head] == halves_handed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      markers_placed <= 0;
      markers_passed <= 0;
      marker_transfer_before <= 1'b0;
    end else begin
      if (alloc_marker) begin
        marker_entries[markers_placed%MARKER_MODEL] <= reader_buffer_alloc;
        marker_seq[markers_placed%MARKER_MODEL] <= halves_allocated;
        markers_placed <= markers_placed + 1;
      end
      if (marker_transfer) markers_passed <= markers_passed + 1;
      marker_transfer_before <= marker_transfer;
    end
  end

  a_marker_in_ring_order :
  assert property (@(posedge clk) !rst_n || !armed || (!(buffer_quant_half_valid && offer_is_marker) || (marker_due &&
      buffer_quant_half.entry.job == marker_entries[marker_head].job &&
      buffer_quant_half.entry.page == marker_entries[marker_head].page &&
      buffer_quant_half.entry.format == marker_entries[marker_head].format &&
      buffer_quant_half.entry.dst_frame == marker_entries[marker_head].dst_frame &&
      buffer_quant_half.entry.status == marker_entries[marker_head].status &&
      !buffer_quant_half.error)))
  else $error("end marker offered out of ring order or with the wrong fields");

  a_half_after_due_marker :
  assert property (@(posedge clk) !rst_n || !armed || (!(buffer_quant_half_valid && !offer_is_marker) || !marker_due))
  else $error("half offered ahead of an end marker allocated before it");

  // A marker transfer releases no slot: the slots held after it are those before it and any
  // allocated in the same cycle.
  logic [HALF_SLOTS-1:0] allocated_before;
  logic [HALF_SLOTS-1:0] allocated_new;

  always_ff @(posedge clk) begin
    allocated_before <= allocated_slots;
    allocated_new <= alloc_half ? HALF_SLOTS'(1) << reader_buffer_alloc_slot : '0;
  end

  a_marker_frees_no_slot :
  assert property (@(posedge clk) !rst_n || !armed || (!marker_transfer_before ||
      allocated_slots == (allocated_before | allocated_new)))
  else $error("an end marker released a slot");

  a_marker_queue_bound :
  assert property (@(posedge clk) !rst_n || !armed || (int'(marker_count) == markers_placed - markers_passed &&
      marker_count <= ($clog2(
      JOBS + 1
  ))'(JOBS)))
  else $error("marker queue holds %0d, model %0d", marker_count, markers_placed - markers_passed);

  a_marker_queue_no_overflow :
  assert property (@(posedge clk) !rst_n || !armed || (!alloc_marker || markers_placed - markers_passed < JOBS))
  else $error("end marker placed with the queue full");

  a_marker_release_pulse :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_reader_marker_free == marker_transfer_before))
  else $error("marker release pulse does not follow a marker transfer");

  // LANDING
  // Beats of every ID are counted here on their own; each lands at burst x 8 + count of its
  // slot, into a word not yet written since the slot's allocation.
  logic [PAGE_IDS-1:0][BEAT_W-1:0] beat_count;
  logic [LANDING_DELAY-1:0] land_history;
  slot_t [LANDING_DELAY-1:0] land_slot_history;
  word_t [LANDING_DELAY-1:0] land_word_history;
  logic [HALF_SLOTS-1:0][HALF_WORDS-1:0] landed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count   <= '0;
      land_history <= '0;
    end else begin
      if (page_beat) begin
        beat_count[m_axi_rid[SLOT_W+BURST_W-1:0]] <= beat_count[m_axi_rid[SLOT_W+BURST_W-1:0]] +
            1'b1;
      end
      land_history <= {land_history[0], page_beat};
    end
  end

  always_ff @(posedge clk) begin
    land_slot_history <= {land_slot_history[0], beat_slot};
    land_word_history <= {
      land_word_history[0], m_axi_rid[BURST_W-1:0], beat_count[m_axi_rid[SLOT_W+BURST_W-1:0]]
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed <= '0;
    end else begin
      if (write_valid) landed[write_slot][write_word] <= 1'b1;
      if (alloc_half) landed[reader_buffer_alloc_slot] <= '0;
    end
  end

  a_page_beat_to_open_slot :
  assert property (@(posedge clk) !rst_n || !armed || (!page_beat || allocated[beat_slot]))
  else $error("page beat for ID %0d with its slot not open for landing", m_axi_rid);

  a_landing_place :
  assert property (@(posedge clk) !rst_n || !armed || (write_valid == land_history[LANDING_DELAY-1] && (!write_valid ||
      (write_slot == land_slot_history[LANDING_DELAY-1] &&
       write_word == land_word_history[LANDING_DELAY-1]))))
  else $error("page beat landed at slot %0d word %0d, not at its place", write_slot, write_word);

  a_landing_once :
  assert property (@(posedge clk) !rst_n || !armed || (!write_valid || !landed[write_slot][write_word]))
  else $error("slot %0d word %0d landed twice", write_slot, write_word);

  // COMPLETION
  // A half completes exactly MERGE_DELAY cycles after its 64th landing and at no other time.
  logic [HALF_SLOTS-1:0][MERGE_DELAY-1:0] last_landing;
  logic [HALF_SLOTS-1:0] complete_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_landing <= '0;
      complete_before <= '0;
    end else begin
      for (int slot = 0; slot < HALF_SLOTS; slot++) begin
        last_landing[slot] <= {
          last_landing[slot][MERGE_DELAY-2:0],
          write_valid && write_slot == slot_t'(slot) &&
              (landed[slot] | (HALF_WORDS'(1) << write_word)) == '1
        };
      end
      complete_before <= complete;
      if (alloc_half) complete_before[reader_buffer_alloc_slot] <= 1'b0;
    end
  end

  for (genvar slot = 0; slot < HALF_SLOTS; slot++) begin : g_slot
    a_complete_at_last_beat :
    assert property (@(posedge clk) !rst_n || !armed || ((complete[slot] && !complete_before[slot]) ==
        last_landing[slot][MERGE_DELAY-1]))
    else $error("slot %0d completed other than at its last landed beat", slot);

    a_complete_means_landed :
    assert property (@(posedge clk) !rst_n || !armed || (!(complete[slot] && allocated[slot]) ||
        landed[slot] == '1))
    else $error("slot %0d complete with words missing", slot);

    // No macro is enabled on a cycle without a landing write or drain read of its slot.
    a_enable_only_on_access :
    assert property (@(posedge clk) !rst_n || !armed || (slot_enable[slot] == ((write_valid && write_slot == slot_t'(slot)) ||
        (quant_buffer_read_valid && quant_buffer_read_slot == slot_t'(slot)))))
    else $error("macros of slot %0d enabled without an access", slot);
  end

  // RING HEAD
  half_ready_t offered;
  logic offer_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_waiting <= 1'b0;
    else offer_waiting <= buffer_quant_half_valid && !quant_buffer_half_ready;
  end

  always_ff @(posedge clk) begin
    offered <= buffer_quant_half;
  end

  a_head_stable :
  assert property (@(posedge clk) !rst_n || !armed || (!offer_waiting || (buffer_quant_half_valid && buffer_quant_half == offered)))
  else $error("ring head changed before the quantizer took it");

  a_head_in_ring_order :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_quant_half_valid || offer_is_marker ||
      buffer_quant_half.slot == head))
  else $error("slot %0d offered out of ring order", buffer_quant_half.slot);

  a_head_complete :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_quant_half_valid || offer_is_marker ||
      (allocated[head] && complete[head] && buffer_quant_half.entry == entries[head] &&
       landed[head] == '1)))
  else $error("slot %0d offered before it is complete", head);

  // HALF STATUS AND MAXIMUM
  // Recomputed here from the R beats: error flags with DECERR over SLVERR, and the largest
  // finite normal magnitude of the valid tokens.
  logic [HALF_SLOTS-1:0] failed;
  logic [HALF_SLOTS-1:0] decerr;
  logic [HALF_SLOTS-1:0][MAG_W-1:0] maximum;
  logic [MAG_W-1:0] beat_maximum;
  logic beat_masked;

  always_comb begin
    beat_masked = {1'b0, m_axi_rid[BURST_W-1:0], beat_count[m_axi_rid[SLOT_W+BURST_W-1:0]][2]} >=
        entries[beat_slot].tokens;
    beat_maximum = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (!beat_masked && m_axi_rdata[16*lane+7+:8] != 8'h00 &&
          m_axi_rdata[16*lane+7+:8] != 8'hFF && m_axi_rdata[16*lane+:MAG_W] > beat_maximum) begin
        beat_maximum = m_axi_rdata[16*lane+:MAG_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failed  <= '0;
      decerr  <= '0;
      maximum <= '0;
    end else begin
      if (page_beat) begin
        if (m_axi_rresp[1]) failed[beat_slot] <= 1'b1;
        if (m_axi_rresp == RESP_DECERR) decerr[beat_slot] <= 1'b1;
        if (beat_maximum > maximum[beat_slot]) maximum[beat_slot] <= beat_maximum;
      end
      if (alloc_half) begin
        failed[reader_buffer_alloc_slot]  <= 1'b0;
        decerr[reader_buffer_alloc_slot]  <= 1'b0;
        maximum[reader_buffer_alloc_slot] <= '0;
      end
    end
  end

  a_half_status :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_quant_half_valid || offer_is_marker ||
      (buffer_quant_half.error == failed[head] && buffer_quant_half.max_magnitude == maximum[head] &&
       (!failed[head] || buffer_quant_half.status == read_status(
      entries[head].kind == HALF_VALUE ? RCLASS_VALUE : RCLASS_KEY,
      decerr[head] ? RESP_DECERR : RESP_SLVERR
  )))))
  else $error("slot %0d offered with the wrong maximum or status", head);

  // DRAIN
  logic [BUFFER_READ_LATENCY-1:0] read_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_history <= '0;
    else read_history <= {read_history[BUFFER_READ_LATENCY-2:0], quant_buffer_read_valid};
  end

  a_drain_only_handed :
  assert property (@(posedge clk) !rst_n || !armed || (!quant_buffer_read_valid || handed[quant_buffer_read_slot]))
  else $error("slot %0d drained before it was complete and taken", quant_buffer_read_slot);

  a_drain_not_landing :
  assert property (@(posedge clk) !rst_n || !armed || (!(quant_buffer_read_valid && write_valid &&
      quant_buffer_read_slot == write_slot)))
  else $error("landing write and drain read on slot %0d in one cycle", write_slot);

  a_drain_latency :
  assert property (@(posedge clk) !rst_n || !armed || (buffer_quant_read_valid == read_history[BUFFER_READ_LATENCY-1]))
  else $error("drain data not returned after %0d cycles", BUFFER_READ_LATENCY);

  // IDLE
  a_idle_empty :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_fe_idle || (allocated == '0 && !buffer_quant_half_valid &&
      markers_placed == markers_passed &&
      !write_valid && land_history == '0)))
  else $error("idle with a slot open or a beat in flight");

  // The stop names the job of the failing slot.
  job_t [LANDING_DELAY-1:0] stop_job_history;
  always_ff @(posedge clk) stop_job_history <= {stop_job_history[0], entries[beat_slot].job};

  a_stop_job :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_reader_stop_valid ||
      buffer_reader_stop_job == stop_job_history[LANDING_DELAY-1]))
  else $error("stop names job %0d, not the failing slot's", buffer_reader_stop_job);

endmodule

bind shr_kvq_buffer shr_kvq_buffer_checker u_buffer_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .m_axi_rid                (m_axi_rid),
    .m_axi_rdata              (m_axi_rdata),
    .m_axi_rresp              (m_axi_rresp),
    .m_axi_rvalid             (m_axi_rvalid),
    .m_axi_rready             (m_axi_rready),
    .reader_buffer_alloc_valid(reader_buffer_alloc_valid),
    .reader_buffer_alloc_slot (reader_buffer_alloc_slot),
    .reader_buffer_alloc      (reader_buffer_alloc),
    .buffer_reader_table_valid(buffer_reader_table_valid),
    .buffer_reader_stop_valid (buffer_reader_stop_valid),
    .buffer_reader_stop_job   (buffer_reader_stop_job),
    .buffer_reader_marker_free(buffer_reader_marker_free),
    .buffer_fe_desc_valid     (buffer_fe_desc_valid),
    .buffer_fe_err_valid      (buffer_fe_err_valid),
    .buffer_fe_err            (buffer_fe_err),
    .buffer_fe_read_beat      (buffer_fe_read_beat),
    .buffer_fe_idle           (buffer_fe_idle),
    .buffer_quant_half_valid  (buffer_quant_half_valid),
    .quant_buffer_half_ready  (quant_buffer_half_ready),
    .buffer_quant_half        (buffer_quant_half),
    .quant_buffer_read_valid  (quant_buffer_read_valid),
    .quant_buffer_read_slot   (quant_buffer_read_slot),
    .buffer_quant_read_valid  (buffer_quant_read_valid),
    .write_valid              (page_valid_s1),
    .write_slot               (slot_s1),
    .write_word               (place_s1),
    .slot_enable              (slot_enable),
    .complete                 (complete),
    .allocated_slots          (allocated),
    .marker_count             (marker_count)
);
