// Assertions on the quantizer's page reader: AR channel, read IDs, slot ring and job order.
module shr_kvq_reader_checker
  import shr_kvq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input id_t         m_axi_arid,
    input addr_t       m_axi_araddr,
    input logic  [7:0] m_axi_arlen,
    input logic  [2:0] m_axi_arsize,
    input logic  [1:0] m_axi_arburst,
    input logic  [3:0] m_axi_arcache,
    input logic  [2:0] m_axi_arprot,
    input logic        m_axi_arvalid,
    input logic        m_axi_arready,

    input logic     fe_reader_desc_valid,
    input logic     reader_fe_desc_ready,
    input addr_t    fe_reader_desc_addr,
    input logic     buffer_fe_desc_valid,
    input logic     fe_reader_job_valid,
    input logic     reader_fe_job_ready,
    input kvq_job_t fe_reader_job,

    input logic        buffer_reader_table_valid,
    input logic        reader_buffer_alloc_valid,
    input slot_t       reader_buffer_alloc_slot,
    input slot_entry_t reader_buffer_alloc,
    input logic        buffer_reader_stop_valid,
    input job_t        buffer_reader_stop_job,
    input logic        quant_reader_free,
    input logic        writer_reader_stop_valid,
    input job_t        writer_reader_stop_job,
    input logic        reader_fe_err_valid,
    input err_event_t  reader_fe_err,
    input logic        reader_fe_idle
);

  localparam int unsigned PAGE_IDS = HALF_SLOTS * HALF_BURSTS;
  localparam int unsigned BURST_W = $clog2(HALF_BURSTS);
  localparam int unsigned LINE_SHIFT = $clog2(BURST_BEATS * BEAT_BYTES);
  localparam int unsigned OPEN_JOBS = JOBS;  // jobs accepted and not yet ended in the ring
  localparam int unsigned STOP_DELAY = 2;  // stop pulse to the last allocation it may not stop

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

  logic  ar_accept;
  logic  page_ar;
  slot_t ar_slot;
  logic  job_accept;
  logic  desc_accept;

  assign ar_accept = m_axi_arvalid && m_axi_arready;
  assign page_ar = ar_accept && !m_axi_arid[ID_W-1];
  assign ar_slot = m_axi_arid[BURST_W+:SLOT_W];
  assign job_accept = fe_reader_job_valid && reader_fe_job_ready;
  assign desc_accept = fe_reader_desc_valid && reader_fe_desc_ready;

  logic end_alloc;
  logic half_alloc;

  assign end_alloc  = reader_buffer_alloc_valid && reader_buffer_alloc.kind == HALF_END;
  assign half_alloc = reader_buffer_alloc_valid && reader_buffer_alloc.kind != HALF_END;

  // AR HANDSHAKE
  logic ar_waiting;
  logic [ID_W+ADDR_W+8-1:0] ar_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_waiting <= 1'b0;
    else ar_waiting <= m_axi_arvalid && !m_axi_arready;
  end

  always_ff @(posedge clk) ar_held <= {m_axi_arid, m_axi_araddr, m_axi_arlen};

  a_ar_stable :
  assert property (@(posedge clk) !rst_n || !armed || (!ar_waiting ||
      (m_axi_arvalid && {m_axi_arid, m_axi_araddr, m_axi_arlen} == ar_held)))
  else $error("AR changed before arready");

  a_ar_fields :
  assert property (@(posedge clk) !rst_n || !armed || (!m_axi_arvalid || (m_axi_arsize == 3'd6 && m_axi_arburst == 2'b01 &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'd0 && m_axi_araddr[5:0] == '0 &&
      m_axi_arid <= ID_TABLE && {1'b0, m_axi_araddr[8:6]} + m_axi_arlen[3:0] < 4'd8 &&
      m_axi_arlen == (m_axi_arid[ID_W-1] ? 8'd0 : 8'(BURST_BEATS - 1)))))
  else $error("AR fields out of the AXI rules");

  // SLOT RING
  // A slot is in use from its allocation to its free pulse; frees come in ring order.
  slot_t alloc_pointer;
  slot_t free_pointer;
  logic [HALF_SLOTS-1:0] in_use;
  logic [HALF_SLOTS-1:0] end_marker;
  addr_t [HALF_SLOTS-1:0] half_addr;
  logic [PAGE_IDS-1:0] issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pointer <= '0;
      free_pointer <= '0;
      in_use <= '0;
      end_marker <= '0;
      issued <= '0;
    end else begin
      if (quant_reader_free) begin
        free_pointer <= free_pointer + 1'b1;
        in_use[free_pointer] <= 1'b0;
      end
      if (reader_buffer_alloc_valid) begin
        alloc_pointer <= alloc_pointer + 1'b1;
        in_use[reader_buffer_alloc_slot] <= 1'b1;
        end_marker[reader_buffer_alloc_slot] <= reader_buffer_alloc.kind == HALF_END;
        issued[reader_buffer_alloc_slot*HALF_BURSTS+:HALF_BURSTS] <= '0;
      end
      if (page_ar) issued[m_axi_arid[SLOT_W+BURST_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reader_buffer_alloc_valid)
      half_addr[reader_buffer_alloc_slot] <= reader_buffer_alloc.src_addr;
  end

  a_alloc_ring_order :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_buffer_alloc_valid || reader_buffer_alloc_slot == alloc_pointer))
  else $error("slot %0d allocated out of ring order", reader_buffer_alloc_slot);

  a_alloc_free_slot :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_buffer_alloc_valid || !in_use[reader_buffer_alloc_slot]))
  else $error("slot %0d allocated again before its drain ended", reader_buffer_alloc_slot);

  a_free_in_use :
  assert property (@(posedge clk) !rst_n || !armed || (!quant_reader_free || in_use[free_pointer]))
  else $error("free pulse with no slot in use");

  // PAGE READS
  // Each burst of a half goes out once, at its place in the half, while the slot is in use.
  a_page_id_once :
  assert property (@(posedge clk) !rst_n || !armed || (!page_ar || (in_use[ar_slot] && !end_marker[ar_slot] &&
      !issued[m_axi_arid[SLOT_W+BURST_W-1:0]])))
  else $error("page read ID %0d issued twice or for a slot not in use", m_axi_arid);

  a_page_address :
  assert property (@(posedge clk) !rst_n || !armed || (!page_ar || m_axi_araddr == {
      half_addr[ar_slot][ADDR_W-1:LINE_SHIFT] + (ADDR_W - LINE_SHIFT)'(m_axi_arid[BURST_W-1:0]),
      LINE_SHIFT'(0)
  }))
  else $error("page read ID %0d at address %h, not its burst's", m_axi_arid, m_axi_araddr);

  a_half_read_whole :
  assert property (@(posedge clk) !rst_n || !armed || (!quant_reader_free || end_marker[free_pointer] ||
      issued[free_pointer*HALF_BURSTS+:HALF_BURSTS] == '1))
  else $error("slot %0d freed with bursts never issued", free_pointer);

  // DESCRIPTOR AND BLOCK-TABLE IDS
  logic desc_outstanding;
  logic table_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_outstanding  <= 1'b0;
      table_outstanding <= 1'b0;
    end else begin
      if (ar_accept && m_axi_arid == ID_DESCRIPTOR) desc_outstanding <= 1'b1;
      else if (buffer_fe_desc_valid) desc_outstanding <= 1'b0;
      if (ar_accept && m_axi_arid == ID_TABLE) table_outstanding <= 1'b1;
      else if (buffer_reader_table_valid) table_outstanding <= 1'b0;
    end
  end

  a_desc_id_once :
  assert property (@(posedge clk) !rst_n || !armed || (!(ar_accept && m_axi_arid == ID_DESCRIPTOR) || !desc_outstanding))
  else $error("descriptor read issued with one outstanding");

  a_table_id_once :
  assert property (@(posedge clk) !rst_n || !armed || (!(ar_accept && m_axi_arid == ID_TABLE) || !table_outstanding))
  else $error("block-table read issued with one outstanding");

  a_table_beat_expected :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_reader_table_valid || table_outstanding))
  else $error("block-table beat with no read outstanding");

  // STOPS
  // No K half of a stopped job is allocated from STOP_DELAY cycles after the stop.
  logic [JOBS-1:0] stopped;
  logic [JOBS-1:0][STOP_DELAY-1:0] stop_history;
  logic [JOBS-1:0] stop_settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= '0;
      stop_history <= '0;
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        stop_history[job] <= {stop_history[job][STOP_DELAY-2:0], stopped[job]};
        if (job_accept && fe_reader_job.job == job_t'(job)) begin
          stopped[job] <= 1'b0;
          stop_history[job] <= '0;
        end else if ((buffer_reader_stop_valid && buffer_reader_stop_job == job_t'(job)) ||
                     (writer_reader_stop_valid && writer_reader_stop_job == job_t'(job))) begin
          stopped[job] <= 1'b1;
        end
      end
    end
  end

  for (genvar job = 0; job < JOBS; job++) begin : g_job
    assign stop_settled[job] = stop_history[job][STOP_DELAY-1];
  end

  a_no_key_after_stop :
  assert property (@(posedge clk) !rst_n || !armed || (!(half_alloc && reader_buffer_alloc.kind == HALF_KEY &&
      stop_settled[reader_buffer_alloc.job])))
  else $error("K half allocated for stopped job %0d", reader_buffer_alloc.job);

  // JOB ORDER
  // Jobs accepted and not yet ended in the ring, oldest first. The oldest owns every
  // allocation until its end marker.
  localparam int unsigned OPEN_W = $clog2(OPEN_JOBS);

  kvq_job_t [OPEN_JOBS-1:0] open_jobs;
  logic [OPEN_W-1:0] open_head;
  logic [OPEN_W-1:0] open_tail;
  logic [OPEN_W:0] open_count;
  kvq_job_t oldest;
  logic first_half;  // no half of the oldest job allocated yet
  page_t next_page;  // page of the next K half of the oldest job
  logic value_due;  // the last allocation was K of next_page - 1
  assign oldest = open_jobs[open_head];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_head  <= '0;
      open_tail  <= '0;
      open_count <= '0;
      first_half <= 1'b1;
      next_page  <= '0;
      value_due  <= 1'b0;
    end else begin
      open_count <= open_count + (OPEN_W + 1)'(job_accept) - (OPEN_W + 1)'(end_alloc);
      if (job_accept) open_tail <= open_tail + 1'b1;
      if (end_alloc) begin
        open_head  <= open_head + 1'b1;
        first_half <= 1'b1;
        next_page  <= '0;
        value_due  <= 1'b0;
      end
      if (half_alloc) begin
        first_half <= 1'b0;
        if (reader_buffer_alloc.kind == HALF_KEY) begin
          next_page <= reader_buffer_alloc.page + 1'b1;
          value_due <= 1'b1;
        end else begin
          value_due <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) open_jobs[open_tail] <= fe_reader_job;
  end

  a_job_room :
  assert property (@(posedge clk) !rst_n || !armed || (!job_accept || open_count < (OPEN_W + 1)'(OPEN_JOBS) || end_alloc))
  else $error("job accepted with %0d jobs open", OPEN_JOBS);

  a_alloc_oldest_job :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_buffer_alloc_valid ||
      (open_count != '0 && reader_buffer_alloc.job == oldest.job)))
  else $error("allocation for job %0d out of job order", reader_buffer_alloc.job);

  a_invalid_job_no_reads :
  assert property (@(posedge clk) !rst_n || !armed || (!half_alloc || oldest.status == STATUS_OK))
  else $error("half allocated for a job that failed validation");

  a_key_order :
  assert property (@(posedge clk) !rst_n || !armed || (!(half_alloc && reader_buffer_alloc.kind == HALF_KEY) ||
      (reader_buffer_alloc.page == next_page && reader_buffer_alloc.page < oldest.pages)))
  else $error("K half of page %0d out of page order", reader_buffer_alloc.page);

  a_value_after_key :
  assert property (@(posedge clk) !rst_n || !armed || (!(half_alloc && reader_buffer_alloc.kind == HALF_VALUE) ||
      (value_due && reader_buffer_alloc.page + 1'b1 == next_page)))
  else $error("V half of page %0d not right after its K", reader_buffer_alloc.page);

  a_half_fields :
  assert property (@(posedge clk) !rst_n || !armed || (!half_alloc || (reader_buffer_alloc.format == oldest.format &&
      reader_buffer_alloc.last_page == (reader_buffer_alloc.page == oldest.pages - 1'b1) &&
      reader_buffer_alloc.tokens == (reader_buffer_alloc.last_page ?
      oldest.last_tokens : tokens_t'(TOKENS)))))
  else
    $error(
        "half of page %0d with wrong format, last flag or token count", reader_buffer_alloc.page
    );

  // A validation failure ends at page 0 with its own status; a table or address failure at the
  // next page not issued, with no V pending; a clean or stopped job at page n.
  a_end_marker :
  assert property (@(posedge clk) !rst_n || !armed || (!end_alloc || (oldest.status != STATUS_OK ?
      (first_half && reader_buffer_alloc.status == oldest.status &&
       reader_buffer_alloc.page == '0) :
      reader_buffer_alloc.status == STATUS_OK ? reader_buffer_alloc.page == oldest.pages :
      ((!value_due || stopped[reader_buffer_alloc.job]) && reader_buffer_alloc.page >= next_page &&
       (reader_buffer_alloc.status == STATUS_ADDRESS_FAULT ||
        reader_buffer_alloc.status inside {8'h11, 8'h12, 8'h21, 8'h22})))))
  else
    $error(
        "end marker of job %0d with status %h at page %0d",
        reader_buffer_alloc.job,
        reader_buffer_alloc.status,
        reader_buffer_alloc.page
    );

  a_clean_end_complete :
  assert property (@(posedge clk) !rst_n || !armed || (!(end_alloc && oldest.status == STATUS_OK &&
      reader_buffer_alloc.status == STATUS_OK && !stopped[reader_buffer_alloc.job]) ||
      (!value_due && next_page == oldest.pages)))
  else $error("job %0d closed clean before its last page", reader_buffer_alloc.job);

  // BLOCK TABLES
  // A block-table read falls on a beat of an open job's table, never past entry n - 1.
  function automatic logic in_table(input addr_t base, input addr_t address, input page_t pages);
    addr_t last_beat;
    last_beat = base + ADDR_W'({(pages - 1'b1) >> 4, 6'b0});
    return address >= base && address <= last_beat;
  endfunction

  logic table_ar;
  logic table_hit;

  assign table_ar = ar_accept && m_axi_arid == ID_TABLE;

  always_comb begin
    table_hit = 1'b0;
    for (int index = 0; index < OPEN_JOBS; index++) begin
      if (OPEN_W'(index) - open_head < open_count[OPEN_W-1:0] || open_count == (OPEN_W + 1)'(OPEN_JOBS)) begin
        if (open_jobs[index].status == STATUS_OK && (in_table(
                open_jobs[index].src_table, m_axi_araddr, open_jobs[index].pages
            ) || in_table(
                open_jobs[index].dst_table, m_axi_araddr, open_jobs[index].pages
            ))) begin
          table_hit = 1'b1;
        end
      end
    end
  end

  a_table_in_range :
  assert property (@(posedge clk) !rst_n || !armed || (!table_ar || table_hit))
  else $error("block-table read at %h outside the open jobs' tables", m_axi_araddr);

  a_table_error_event :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_fe_err_valid || (!reader_fe_err.write && reader_fe_err.resp[1] &&
      reader_fe_err.source inside {RCLASS_SRC_TABLE, RCLASS_DST_TABLE})))
  else $error("block-table error event with the wrong kind");

  // IDLE
  a_idle_nothing_outstanding :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_fe_idle || (in_use == '0 && !desc_outstanding && !table_outstanding &&
      !m_axi_arvalid && open_count == '0)))
  else $error("reader idle with work or reads outstanding");

  // The descriptor read takes the front end's address.
  addr_t desc_address;
  logic  desc_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) desc_due <= 1'b0;
    else if (desc_accept) desc_due <= 1'b1;
    else if (ar_accept && m_axi_arid == ID_DESCRIPTOR) desc_due <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (desc_accept) desc_address <= fe_reader_desc_addr;
  end

  a_desc_address :
  assert property (@(posedge clk) !rst_n || !armed || (!(ar_accept && m_axi_arid == ID_DESCRIPTOR) ||
      (desc_due && m_axi_araddr == desc_address)))
  else $error("descriptor read without a request or at another address");

endmodule

bind shr_kvq_reader shr_kvq_reader_checker u_reader_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .m_axi_arid               (m_axi_arid),
    .m_axi_araddr             (m_axi_araddr),
    .m_axi_arlen              (m_axi_arlen),
    .m_axi_arsize             (m_axi_arsize),
    .m_axi_arburst            (m_axi_arburst),
    .m_axi_arcache            (m_axi_arcache),
    .m_axi_arprot             (m_axi_arprot),
    .m_axi_arvalid            (m_axi_arvalid),
    .m_axi_arready            (m_axi_arready),
    .fe_reader_desc_valid     (fe_reader_desc_valid),
    .reader_fe_desc_ready     (reader_fe_desc_ready),
    .fe_reader_desc_addr      (fe_reader_desc_addr),
    .buffer_fe_desc_valid     (buffer_fe_desc_valid),
    .fe_reader_job_valid      (fe_reader_job_valid),
    .reader_fe_job_ready      (reader_fe_job_ready),
    .fe_reader_job            (fe_reader_job),
    .buffer_reader_table_valid(buffer_reader_table_valid),
    .reader_buffer_alloc_valid(reader_buffer_alloc_valid),
    .reader_buffer_alloc_slot (reader_buffer_alloc_slot),
    .reader_buffer_alloc      (reader_buffer_alloc),
    .buffer_reader_stop_valid (buffer_reader_stop_valid),
    .buffer_reader_stop_job   (buffer_reader_stop_job),
    .quant_reader_free        (quant_reader_free),
    .writer_reader_stop_valid (writer_reader_stop_valid),
    .writer_reader_stop_job   (writer_reader_stop_job),
    .reader_fe_err_valid      (reader_fe_err_valid),
    .reader_fe_err            (reader_fe_err),
    .reader_fe_idle           (reader_fe_idle)
);
