// Page buffer: R channel, landing by ID and beat count, half maxima, end markers and the ring head.
module shr_kvq_buffer
  import shr_kvq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // R CHANNEL
    input  id_t   m_axi_rid,
    input  data_t m_axi_rdata,
    input  resp_t m_axi_rresp,
    input  logic  m_axi_rlast,
    input  logic  m_axi_rvalid,
    output logic  m_axi_rready,

    // READER
    input  logic        reader_buffer_alloc_valid,
    input  slot_t       reader_buffer_alloc_slot,
    input  slot_entry_t reader_buffer_alloc,
    output logic        buffer_reader_table_valid,
    output kvq_beat_t   buffer_reader_table,
    output logic        buffer_reader_stop_valid,
    output job_t        buffer_reader_stop_job,
    output logic        buffer_reader_marker_free,

    // FRONT END
    output logic       buffer_fe_desc_valid,
    output kvq_beat_t  buffer_fe_desc,
    output logic       buffer_fe_err_valid,
    output err_event_t buffer_fe_err,
    output logic       buffer_fe_read_beat,
    output logic       buffer_fe_idle,

    // QUANTIZER
    output logic        buffer_quant_half_valid,
    input  logic        quant_buffer_half_ready,
    output half_ready_t buffer_quant_half,
    input  logic        quant_buffer_read_valid,
    input  slot_t       quant_buffer_read_slot,
    input  word_t       quant_buffer_read_word,
    output logic        buffer_quant_read_valid,
    output data_t       buffer_quant_read_data
);

  localparam int unsigned BURST_W = $clog2(HALF_BURSTS);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned PAGE_IDS = HALF_SLOTS * HALF_BURSTS;
  localparam int unsigned ARRIVED_W = WORD_W + 1;
  localparam int unsigned LINE_SHIFT = $clog2(BURST_BEATS * BEAT_BYTES);
  localparam int unsigned SEQ_W = SLOT_W + 1;
  localparam int unsigned MARKER_POINTER_W = $clog2(JOBS);
  localparam int unsigned MARKER_COUNT_W = $clog2(JOBS + 1);

  if (BUFFER_READ_LATENCY != 2) begin : g_latency_check
    $error("shr_kvq_buffer reads in two cycles, not %0d", BUFFER_READ_LATENCY);
  end

  typedef struct packed {
    slot_t slot;
    resp_t resp;
  } beat_side_t;

  // Halves are counted modulo twice the ring, so a full ring and an empty one differ.
  typedef logic [SEQ_W-1:0] seq_t;

  typedef struct packed {
    seq_t    seq;  // halves allocated ahead of the marker
    job_t    job;
    format_e format;
    page_t   page;
    addr_t   dst_frame;
    status_t status;
  } marker_t;

  // R CHANNEL
  // rready rises on the first unit clock edge after reset and then holds while the clock is
  // stopped, because no read can be outstanding before that edge.
  logic  r_valid_s0;
  id_t   r_id_s0;
  resp_t r_resp_s0;
  data_t r_data_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_rready <= 1'b0;
    else m_axi_rready <= 1'b1;
  end

  // Descriptor beats go to the front end from the input register, a cycle ahead of the other
  // routes, so that the clocks of a descriptor error halt stop by the third edge after its last
  // R beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s0 <= 1'b0;
      buffer_fe_desc_valid <= 1'b0;
    end else begin
      r_valid_s0 <= m_axi_rvalid;
      buffer_fe_desc_valid <= m_axi_rvalid && m_axi_rid == ID_DESCRIPTOR;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_s0   <= m_axi_rid;
      r_resp_s0 <= m_axi_rresp;
      r_data_s0 <= m_axi_rdata;
    end
  end

  assign buffer_fe_read_beat = r_valid_s0;
  assign buffer_fe_desc = '{resp: r_resp_s0, data: r_data_s0};

  // SLOT TABLE
  slot_entry_t [HALF_SLOTS-1:0] entries;
  logic [HALF_SLOTS-1:0] allocated;  // from allocation to the head transfer
  logic [HALF_SLOTS-1:0][ARRIVED_W-1:0] arrived;
  logic [HALF_SLOTS-1:0][14:0] maximum;
  logic [HALF_SLOTS-1:0] failed;
  logic [HALF_SLOTS-1:0] decerr;
  logic [HALF_SLOTS-1:0] complete;

  logic alloc_half;
  logic alloc_marker;

  assign alloc_marker = reader_buffer_alloc_valid && reader_buffer_alloc.kind == HALF_END;
  assign alloc_half   = reader_buffer_alloc_valid && !alloc_marker;

  always_ff @(posedge clk) begin
    if (alloc_half) entries[reader_buffer_alloc_slot] <= reader_buffer_alloc;
  end

  // ROUTING AND PLACE
  logic page_beat_s0;
  slot_t slot_s0;
  logic [BURST_W-1:0] burst_s0;
  logic [PAGE_IDS-1:0][BEAT_W-1:0] beat_count;
  word_t place_s0;
  logic masked_s0;
  /* verilator lint_off UNUSEDSIGNAL */
  slot_entry_t entry_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign page_beat_s0 = r_valid_s0 && !r_id_s0[ID_W-1];
  assign slot_s0 = r_id_s0[BURST_W+:SLOT_W];
  assign burst_s0 = r_id_s0[BURST_W-1:0];
  assign entry_s0 = entries[slot_s0];
  assign place_s0 = {burst_s0, beat_count[r_id_s0[SLOT_W+BURST_W-1:0]]};
  assign masked_s0 = {1'b0, place_s0[WORD_W-1:2]} >= entry_s0.tokens;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (page_beat_s0) begin
      beat_count[r_id_s0[SLOT_W+BURST_W-1:0]] <= beat_count[r_id_s0[SLOT_W+BURST_W-1:0]] + 1'b1;
    end
  end

  // STAGE 1
  logic  page_valid_s1;
  slot_t slot_s1;
  word_t place_s1;
  logic  masked_s1;
  resp_t resp_s1;
  data_t data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_valid_s1 <= 1'b0;
      buffer_reader_table_valid <= 1'b0;
      buffer_reader_stop_valid <= 1'b0;
      buffer_fe_err_valid <= 1'b0;
    end else begin
      page_valid_s1 <= page_beat_s0;
      buffer_reader_table_valid <= r_valid_s0 && r_id_s0 == ID_TABLE;
      buffer_reader_stop_valid <= page_beat_s0 && r_resp_s0[1];
      buffer_fe_err_valid <= page_beat_s0 && r_resp_s0[1];
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_s0) begin
      resp_s1 <= r_resp_s0;
      data_s1 <= r_data_s0;
    end
    if (page_beat_s0) begin
      slot_s1   <= slot_s0;
      place_s1  <= place_s0;
      masked_s1 <= masked_s0;
    end
  end

  assign buffer_reader_table = '{resp: resp_s1, data: data_s1};

  // READ ERRORS
  always_ff @(posedge clk) begin
    if (page_beat_s0 && r_resp_s0[1]) begin
      buffer_reader_stop_job <= entry_s0.job;
      buffer_fe_err <= '{
          write: 1'b0,
          resp: r_resp_s0,
          job: entry_s0.job,
          source: entry_s0.kind == HALF_VALUE ? RCLASS_VALUE : RCLASS_KEY,
          addr: {
            entry_s0.src_addr[ADDR_W-1:LINE_SHIFT] + (ADDR_W - LINE_SHIFT)'(burst_s0),
            LINE_SHIFT'(0)
          }
      };
    end
  end

  // LANDING AND DRAIN
  // Chip enables of the slots, watched by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HALF_SLOTS-1:0] slot_enable;
  /* verilator lint_on UNUSEDSIGNAL */
  logic store_busy;

  shr_kvq_buffer_store u_store (
      .clk            (clk),
      .rst_n          (rst_n),
      .write_valid    (page_valid_s1),
      .write_slot     (slot_s1),
      .write_word     (place_s1),
      .write_data     (data_s1),
      .read_valid     (quant_buffer_read_valid),
      .read_slot      (quant_buffer_read_slot),
      .read_word      (quant_buffer_read_word),
      .read_data_valid(buffer_quant_read_valid),
      .read_data      (buffer_quant_read_data),
      .slot_enable    (slot_enable),
      .busy           (store_busy)
  );

  // HALF MAXIMUM
  logic merge_valid;
  logic [14:0] beat_maximum;
  beat_side_t merge_side;
  logic max_busy;

  shr_kvq_buffer_max #(
      .SIDE_W($bits(beat_side_t))
  ) u_max (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (page_valid_s1),
      .in_data  (data_s1),
      .in_masked(masked_s1),
      .in_side  (beat_side_t'{slot: slot_s1, resp: resp_s1}),
      .out_valid(merge_valid),
      .out_max  (beat_maximum),
      .out_side (merge_side),
      .busy     (max_busy)
  );

  // SLOT STATE
  // A half is complete once its 64th beat has been merged into the maximum.
  logic  head_transfer;
  logic  offer_marker;  // the offer at the head is an end marker
  logic  half_transfer;
  logic  marker_transfer;
  seq_t  head_seq;
  slot_t head;

  assign head_transfer = buffer_quant_half_valid && quant_buffer_half_ready;
  assign half_transfer = head_transfer && !offer_marker;
  assign marker_transfer = head_transfer && offer_marker;
  assign head = head_seq[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      arrived <= '0;
      maximum <= '0;
      failed <= '0;
      decerr <= '0;
      complete <= '0;
    end else begin
      if (merge_valid) begin
        arrived[merge_side.slot] <= arrived[merge_side.slot] + 1'b1;
        if (beat_maximum > maximum[merge_side.slot]) maximum[merge_side.slot] <= beat_maximum;
        if (merge_side.resp[1]) failed[merge_side.slot] <= 1'b1;
        if (merge_side.resp == RESP_DECERR) decerr[merge_side.slot] <= 1'b1;
        if (arrived[merge_side.slot] == ARRIVED_W'(HALF_WORDS - 1)) begin
          complete[merge_side.slot] <= 1'b1;
        end
      end
      if (half_transfer) allocated[head] <= 1'b0;
      if (alloc_half) begin
        allocated[reader_buffer_alloc_slot] <= 1'b1;
        arrived[reader_buffer_alloc_slot] <= '0;
        maximum[reader_buffer_alloc_slot] <= '0;
        failed[reader_buffer_alloc_slot] <= 1'b0;
        decerr[reader_buffer_alloc_slot] <= 1'b0;
        complete[reader_buffer_alloc_slot] <= 1'b0;
      end
    end
  end

  // MARKER QUEUE
  // Each marker is tagged with the count of halves allocated ahead of it. It is offered once
  // every one of those halves has been handed over, ahead of the half allocated after it.
  seq_t alloc_seq;
  marker_t [JOBS-1:0] markers;
  logic [MARKER_POINTER_W-1:0] marker_write;
  logic [MARKER_POINTER_W-1:0] marker_read;
  logic [MARKER_COUNT_W-1:0] marker_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_seq <= '0;
      marker_write <= '0;
      marker_read <= '0;
      marker_count <= '0;
    end else begin
      if (alloc_half) alloc_seq <= alloc_seq + 1'b1;
      if (alloc_marker) marker_write <= marker_write + 1'b1;
      if (marker_transfer) marker_read <= marker_read + 1'b1;
      marker_count <= marker_count + MARKER_COUNT_W'(alloc_marker) -
          MARKER_COUNT_W'(marker_transfer);
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_marker) begin
      markers[marker_write] <= '{
          seq: alloc_seq,
          job: reader_buffer_alloc.job,
          format: reader_buffer_alloc.format,
          page: reader_buffer_alloc.page,
          dst_frame: reader_buffer_alloc.dst_frame,
          status: reader_buffer_alloc.status
      };
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffer_reader_marker_free <= 1'b0;
    else buffer_reader_marker_free <= marker_transfer;
  end

  // RING HEAD
  // The head is offered from flops. On a transfer the item after it is loaded at once, so
  // complete halves and markers go out back to back. A marker pushed in this cycle is seen
  // in the next, which is early enough because no half allocated after it is complete yet.
  seq_t offer_seq;
  slot_t offer_slot;
  logic [MARKER_POINTER_W-1:0] offer_marker_index;
  logic markers_left;
  marker_t offer_queue_head;
  logic offer_marker_ready;
  logic offer_half_ready;
  slot_entry_t offer_marker_entry;

  assign offer_seq = head_seq + SEQ_W'(half_transfer);
  assign offer_slot = offer_seq[SLOT_W-1:0];
  assign offer_marker_index = marker_read + MARKER_POINTER_W'(marker_transfer);
  assign markers_left = marker_count > MARKER_COUNT_W'(marker_transfer);
  assign offer_queue_head = markers[offer_marker_index];
  assign offer_marker_ready = markers_left && offer_queue_head.seq == offer_seq;
  assign offer_half_ready = allocated[offer_slot] && complete[offer_slot];

  always_comb begin
    offer_marker_entry = '0;
    offer_marker_entry.kind = HALF_END;
    offer_marker_entry.job = offer_queue_head.job;
    offer_marker_entry.format = offer_queue_head.format;
    offer_marker_entry.page = offer_queue_head.page;
    offer_marker_entry.dst_frame = offer_queue_head.dst_frame;
    offer_marker_entry.status = offer_queue_head.status;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seq <= '0;
      buffer_quant_half_valid <= 1'b0;
      offer_marker <= 1'b0;
    end else begin
      if (half_transfer) head_seq <= offer_seq;
      if (!buffer_quant_half_valid || head_transfer) begin
        buffer_quant_half_valid <= offer_marker_ready || offer_half_ready;
        offer_marker <= offer_marker_ready;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!buffer_quant_half_valid || head_transfer) begin
      if (offer_marker_ready) begin
        buffer_quant_half <= '{
            slot: offer_slot,
            entry: offer_marker_entry,
            max_magnitude: '0,
            error: 1'b0,
            status: STATUS_OK
        };
      end else begin
        buffer_quant_half <= '{
            slot: offer_slot,
            entry: entries[offer_slot],
            max_magnitude: maximum[offer_slot],
            error: failed[offer_slot],
            status:
            read_status
            (
                entries[offer_slot].kind
                ==
                HALF_VALUE
                ?
                RCLASS_VALUE :
                RCLASS_KEY,
                decerr[offer_slot]
                ?
                RESP_DECERR :
                RESP_SLVERR
            )
        };
      end
    end
  end

  // IDLE
  // A descriptor beat in the input register is taken by the front end in this cycle, so it does
  // not hold the flag low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_fe_idle <= 1'b1;
    end else begin
      buffer_fe_idle <= allocated == '0 && marker_count == '0 && !m_axi_rvalid &&
          !(r_valid_s0 && r_id_s0 != ID_DESCRIPTOR) &&
          !page_valid_s1 && !max_busy && !store_busy &&
          !quant_buffer_read_valid && !reader_buffer_alloc_valid && !buffer_quant_half_valid;
    end
  end

  // rlast is implied by the beat count of each ID.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rlast;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_rlast = m_axi_rlast;

endmodule
