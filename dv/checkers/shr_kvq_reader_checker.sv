// Assertions on the quantizer's page reader: AR channel, read IDs, pair store, slot ring, job order.
module shr_kvq_reader_checker
  import shr_kvq_pkg::*;
  import shr_kvq_reader_pkg::*;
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
    input kvq_beat_t   buffer_reader_table,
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
    input logic        reader_fe_idle,

    // PAIR STORE
    input logic                           table_req_taken,
    input logic                           table_req_second,
    input pair_index_t                    request_entry,
    input pair_state_e [PAIR_ENTRIES-1:0] pair_state,
    input logic        [PAIR_ENTRIES-1:0] pair_drop,
    input job_t        [PAIR_ENTRIES-1:0] pair_job,
    input table_beat_t [PAIR_ENTRIES-1:0] pair_beat,
    input data_t       [PAIR_ENTRIES-1:0] src_data,
    input data_t       [PAIR_ENTRIES-1:0] dst_data,
    input logic        [PAIR_ENTRIES-1:0] current,
    input logic                           head_valid,
    input kvq_job_t                       head_job,
    input table_beat_t                    head_beat,
    input logic                           head_pop,
    input logic                           head_closing,
    input logic                           launch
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
  // A half's slot is in use from its allocation to its free pulse; frees come in ring order.
  // An end marker travels beside the ring and takes no slot.
  slot_t alloc_pointer;
  slot_t free_pointer;
  logic [HALF_SLOTS-1:0] in_use;
  addr_t [HALF_SLOTS-1:0] half_addr;
  logic [PAGE_IDS-1:0] issued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_pointer <= '0;
      free_pointer <= '0;
      in_use <= '0;
      issued <= '0;
    end else begin
      if (quant_reader_free) begin
        free_pointer <= free_pointer + 1'b1;
        in_use[free_pointer] <= 1'b0;
      end
      if (half_alloc) begin
        alloc_pointer <= alloc_pointer + 1'b1;
        in_use[reader_buffer_alloc_slot] <= 1'b1;
        issued[reader_buffer_alloc_slot*HALF_BURSTS+:HALF_BURSTS] <= '0;
      end
      if (page_ar) issued[m_axi_arid[SLOT_W+BURST_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (half_alloc) half_addr[reader_buffer_alloc_slot] <= reader_buffer_alloc.src_addr;
  end

  a_alloc_ring_order :
  assert property (@(posedge clk) !rst_n || !armed || (!half_alloc || reader_buffer_alloc_slot == alloc_pointer))
  else $error("slot %0d allocated out of ring order", reader_buffer_alloc_slot);

  a_alloc_free_slot :
  assert property (@(posedge clk) !rst_n || !armed || (!half_alloc || !in_use[reader_buffer_alloc_slot]))
  else $error("slot %0d allocated again before its drain ended", reader_buffer_alloc_slot);

  a_free_in_use :
  assert property (@(posedge clk) !rst_n || !armed || (!quant_reader_free || in_use[free_pointer]))
  else $error("free pulse with no slot in use");

  // PAGE READS
  // Each burst of a half goes out once, at its place in the half, while the slot is in use.
  a_page_id_once :
  assert property (@(posedge clk) !rst_n || !armed || (!page_ar || (in_use[ar_slot] &&
      !issued[m_axi_arid[SLOT_W+BURST_W-1:0]])))
  else $error("page read ID %0d issued twice or for a slot not in use", m_axi_arid);

  a_page_address :
  assert property (@(posedge clk) !rst_n || !armed || (!page_ar || m_axi_araddr == {
      half_addr[ar_slot][ADDR_W-1:LINE_SHIFT] + (ADDR_W - LINE_SHIFT)'(m_axi_arid[BURST_W-1:0]),
      LINE_SHIFT'(0)
  }))
  else $error("page read ID %0d at address %h, not its burst's", m_axi_arid, m_axi_araddr);

  a_half_read_whole :
  assert property (@(posedge clk) !rst_n || !armed || (!quant_reader_free ||
      issued[free_pointer*HALF_BURSTS+:HALF_BURSTS] == '1))
  else $error("slot %0d freed with bursts never issued", free_pointer);

  // DESCRIPTOR AND BLOCK-TABLE IDS
  // Reads on IDs 64 and 65 return in order on their ID, so counts of reads out are enough.
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_READS + 2);
  localparam int unsigned TABLE_COUNT_W = $clog2(2 * TABLE_PAIRS + 2);

  logic desc_ar;
  logic table_ar;
  logic [DESC_COUNT_W-1:0] desc_outstanding;
  logic [TABLE_COUNT_W-1:0] table_outstanding;

  assign desc_ar  = ar_accept && m_axi_arid == ID_DESCRIPTOR;
  assign table_ar = ar_accept && m_axi_arid == ID_TABLE;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_outstanding  <= '0;
      table_outstanding <= '0;
    end else begin
      desc_outstanding <= desc_outstanding + DESC_COUNT_W'(desc_ar) -
          DESC_COUNT_W'(buffer_fe_desc_valid);
      table_outstanding <= table_outstanding + TABLE_COUNT_W'(table_ar) -
          TABLE_COUNT_W'(buffer_reader_table_valid);
    end
  end

  a_desc_reads_outstanding :
  assert property (@(posedge clk) !rst_n || !armed || (!desc_ar ||
      desc_outstanding < DESC_COUNT_W'(DESC_READS)))
  else $error("descriptor read issued with %0d outstanding", DESC_READS);

  a_desc_beat_expected :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_fe_desc_valid ||
      desc_outstanding != '0))
  else $error("descriptor beat with no read outstanding");

  a_table_reads_outstanding :
  assert property (@(posedge clk) !rst_n || !armed || (!table_ar ||
      table_outstanding < TABLE_COUNT_W'(2 * TABLE_PAIRS)))
  else $error("block-table read issued with %0d pairs outstanding", TABLE_PAIRS);

  a_table_beat_expected :
  assert property (@(posedge clk) !rst_n || !armed || (!buffer_reader_table_valid ||
      table_outstanding != '0))
  else $error("block-table beat with no read outstanding");

  // Block-table reads go in pairs on consecutive AR handshakes, source first.
  logic  pair_second_due;
  addr_t pair_src_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pair_second_due <= 1'b0;
    else if (table_ar) pair_second_due <= !pair_second_due;
  end

  always_ff @(posedge clk) begin
    if (table_ar && !pair_second_due) pair_src_addr <= m_axi_araddr;
  end

  a_table_pair_consecutive :
  assert property (@(posedge clk) !rst_n || !armed || (!(ar_accept && pair_second_due) ||
      m_axi_arid == ID_TABLE))
  else $error("read on ID %0d between the two reads of a block-table pair", m_axi_arid);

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

  logic table_hit;
  logic pair_hit;

  // The destination read of a pair is the beat of the source read in the same job's table.
  always_comb begin
    table_hit = 1'b0;
    pair_hit  = 1'b0;
    for (int index = 0; index < OPEN_JOBS; index++) begin
      if (OPEN_W'(index) - open_head < open_count[OPEN_W-1:0] || open_count == (OPEN_W + 1)'(OPEN_JOBS)) begin
        if (open_jobs[index].status == STATUS_OK && (in_table(
                open_jobs[index].src_table, m_axi_araddr, open_jobs[index].pages
            ) || in_table(
                open_jobs[index].dst_table, m_axi_araddr, open_jobs[index].pages
            ))) begin
          table_hit = 1'b1;
        end
        if (open_jobs[index].status == STATUS_OK && in_table(
                open_jobs[index].src_table, pair_src_addr, open_jobs[index].pages
            ) && in_table(
                open_jobs[index].dst_table, m_axi_araddr, open_jobs[index].pages
            ) && pair_src_addr - open_jobs[index].src_table ==
                m_axi_araddr - open_jobs[index].dst_table) begin
          pair_hit = 1'b1;
        end
      end
    end
  end

  a_table_in_range :
  assert property (@(posedge clk) !rst_n || !armed || (!table_ar || table_hit))
  else $error("block-table read at %h outside the open jobs' tables", m_axi_araddr);

  a_table_pair_beat :
  assert property (@(posedge clk) !rst_n || !armed || (!(table_ar && pair_second_due) || pair_hit))
  else
    $error("block-table pair at %h and %h is not one beat of one job", pair_src_addr, m_axi_araddr);

  a_table_error_event :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_fe_err_valid || (!reader_fe_err.write && reader_fe_err.resp[1] &&
      reader_fe_err.source inside {RCLASS_SRC_TABLE, RCLASS_DST_TABLE})))
  else $error("block-table error event with the wrong kind");

  // IDLE
  a_idle_nothing_outstanding :
  assert property (@(posedge clk) !rst_n || !armed || (!reader_fe_idle || (in_use == '0 && desc_outstanding == '0 && table_outstanding == '0 &&
      !m_axi_arvalid && open_count == '0)))
  else $error("reader idle with work or reads outstanding");

  // Descriptor reads go out in request order with the front end's addresses.
  localparam int unsigned DESC_QUEUE_W = $clog2(DESC_READS);

  addr_t [  DESC_READS-1:0] desc_address;
  logic  [DESC_QUEUE_W-1:0] desc_write;
  logic  [DESC_QUEUE_W-1:0] desc_read;
  logic  [  DESC_QUEUE_W:0] desc_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_write <= '0;
      desc_read  <= '0;
      desc_due   <= '0;
    end else begin
      desc_due <= desc_due + (DESC_QUEUE_W + 1)'(desc_accept) - (DESC_QUEUE_W + 1)'(desc_ar);
      if (desc_accept) desc_write <= desc_write + 1'b1;
      if (desc_ar) desc_read <= desc_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_accept) desc_address[desc_write] <= fe_reader_desc_addr;
  end

  a_desc_address :
  assert property (@(posedge clk) !rst_n || !armed || (!desc_ar ||
      (desc_due != '0 && m_axi_araddr == desc_address[desc_read])))
  else $error("descriptor read without a request or at another address");

  // PAIR STORE
  // Each pair taken for the AR channel names its store entry; its two beats return in issue
  // order and must land in that entry.
  localparam int unsigned ORDER_W = $clog2(TABLE_PAIRS);

  pair_index_t [TABLE_PAIRS-1:0] issue_entry;
  logic [ORDER_W-1:0] issue_write;
  logic [ORDER_W-1:0] issue_read;
  logic beat_is_dst;
  logic landed;
  logic landed_dst;
  pair_index_t landed_entry;
  kvq_beat_t landed_beat;
  logic pair_issue;

  assign pair_issue = table_req_taken && !table_req_second;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_write <= '0;
      issue_read <= '0;
      beat_is_dst <= 1'b0;
      landed <= 1'b0;
    end else begin
      if (pair_issue) issue_write <= issue_write + 1'b1;
      if (buffer_reader_table_valid) begin
        beat_is_dst <= !beat_is_dst;
        if (beat_is_dst) issue_read <= issue_read + 1'b1;
      end
      landed <= buffer_reader_table_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_issue) issue_entry[issue_write] <= request_entry;
    if (buffer_reader_table_valid) begin
      landed_dst   <= beat_is_dst;
      landed_entry <= issue_entry[issue_read];
      landed_beat  <= buffer_reader_table;
    end
  end

  a_table_beat_entry :
  assert property (@(posedge clk) !rst_n || !armed || (!landed ||
      (landed_dst ? dst_data[landed_entry] : src_data[landed_entry]) == landed_beat.data))
  else $error("block-table beat not written to store entry %0d", landed_entry);

  // A pair is issued for an entry that waits for it, and its destination beat leaves the entry
  // full, or free when its job closed early.
  a_table_issue_pending :
  assert property (@(posedge clk) !rst_n || !armed || (!pair_issue ||
      pair_state[request_entry] == PAIR_PENDING))
  else $error("pair issued for store entry %0d, which holds no request", request_entry);

  a_table_landing :
  assert property (@(posedge clk) !rst_n || !armed || (!(landed && landed_dst) ||
      (pair_drop[landed_entry] ? pair_state[landed_entry] == PAIR_FREE :
       pair_state[landed_entry] == PAIR_FULL)))
  else $error("store entry %0d not full, or not freed when dropped, after its pair", landed_entry);

  // A dropped entry is never held full, keeps its job until freed and never reaches the page
  // sequencer. An entry changes job only through the free state.
  pair_state_e [PAIR_ENTRIES-1:0] state_before;
  logic [PAIR_ENTRIES-1:0] drop_before;
  job_t [PAIR_ENTRIES-1:0] job_before;
  logic entry_kept;
  logic [PAIR_ENTRIES-1:0] entry_steady;
  logic [PAIR_ENTRIES-1:0] dropped_full;
  pair_index_t current_index;
  int unsigned other_entries;
  int unsigned held_entries;

  always_ff @(posedge clk) begin
    state_before <= pair_state;
    drop_before  <= pair_drop;
    job_before   <= pair_job;
  end

  always_comb begin
    other_entries = 0;
    held_entries  = 0;
    current_index = '0;
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      dropped_full[entry] = pair_drop[entry] && pair_state[entry] == PAIR_FULL;
      if (current[entry]) current_index = pair_index_t'(entry);
      entry_steady[entry] = state_before[entry] == PAIR_FREE || pair_state[entry] == PAIR_FREE ||
          (pair_job[entry] == job_before[entry] && (pair_drop[entry] || !drop_before[entry]));
      if (pair_state[entry] != PAIR_FREE) begin
        held_entries++;
        if (!head_valid || pair_job[entry] != head_job.job) other_entries++;
      end
    end
    entry_kept = other_entries < PAIR_ENTRIES;
  end

  a_dropped_not_full :
  assert property (@(posedge clk) !rst_n || !armed || dropped_full == '0)
  else $error("a dropped store entry is held full");

  a_entry_steady :
  assert property (@(posedge clk) !rst_n || !armed || entry_steady == '1)
  else $error("a store entry changed job or lost its drop while in use");

  a_pair_to_head_only :
  assert property (@(posedge clk) !rst_n || !armed || (!launch || (head_valid && $onehot(
      current
  ) && !pair_drop[current_index] && pair_job[current_index] == head_job.job &&
      pair_beat[current_index] == head_beat && pair_state[current_index] == PAIR_FULL)))
  else $error("page launched from a pair that is not the head job's current beat");

  // One entry is always left for the head job's next beat.
  a_entry_kept_for_head :
  assert property (@(posedge clk) !rst_n || !armed || entry_kept)
  else $error("every pair store entry is held by jobs behind the head");

  // JOB OF EACH PAIR
  // Jobs are numbered in dispatch order and leave the head in that order, so a number tells
  // a later job from an earlier one with the same tag. Each entry keeps the number of the job
  // its pair was issued for and the address and pair of each beat that landed in it.
  localparam int unsigned SEQ_W = OPEN_W + 2;

  logic [SEQ_W-1:0] accept_seq;
  logic [SEQ_W-1:0] head_seq;
  logic [JOBS-1:0][SEQ_W-1:0] tag_seq;
  logic [PAIR_ENTRIES-1:0][SEQ_W-1:0] entry_seq;
  addr_t [2*TABLE_PAIRS-1:0] read_addr;
  logic [ORDER_W:0] read_write;
  logic [ORDER_W:0] read_read;
  logic [ORDER_W:0] pair_number;
  logic [TABLE_PAIRS-1:0][ORDER_W:0] issue_number;
  addr_t [PAIR_ENTRIES-1:0] src_landed_addr;
  addr_t [PAIR_ENTRIES-1:0] dst_landed_addr;
  logic [PAIR_ENTRIES-1:0][ORDER_W:0] src_landed_pair;
  logic [PAIR_ENTRIES-1:0][ORDER_W:0] dst_landed_pair;
  logic [SEQ_W-1:0] arrival_seq;
  logic landed_closed;
  logic [PAIR_ENTRIES-1:0] full_one_pair;

  assign arrival_seq = entry_seq[issue_entry[issue_read]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq <= '0;
      head_seq <= '0;
      read_write <= '0;
      read_read <= '0;
      pair_number <= '0;
    end else begin
      if (job_accept) accept_seq <= accept_seq + 1'b1;
      if (head_pop) head_seq <= head_seq + 1'b1;
      if (table_ar) read_write <= read_write + 1'b1;
      if (buffer_reader_table_valid) read_read <= read_read + 1'b1;
      if (pair_issue) pair_number <= pair_number + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) tag_seq[fe_reader_job.job] <= accept_seq;
    if (pair_issue) begin
      entry_seq[request_entry]  <= tag_seq[pair_job[request_entry]];
      issue_number[issue_write] <= pair_number;
    end
    if (table_ar) read_addr[read_write] <= m_axi_araddr;
    if (buffer_reader_table_valid) begin
      if (beat_is_dst) begin
        dst_landed_addr[issue_entry[issue_read]] <= read_addr[read_read];
        dst_landed_pair[issue_entry[issue_read]] <= issue_number[issue_read];
      end else begin
        src_landed_addr[issue_entry[issue_read]] <= read_addr[read_read];
        src_landed_pair[issue_entry[issue_read]] <= issue_number[issue_read];
      end
      landed_closed <= arrival_seq - head_seq >= accept_seq - head_seq ||
          (arrival_seq == head_seq && head_closing);
    end
  end

  always_comb begin
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      full_one_pair[entry] = pair_state[entry] != PAIR_FULL ||
          src_landed_pair[entry] == dst_landed_pair[entry];
    end
  end

  // A pair of a job that closed, or is closing as its last beat lands, is freed at once.
  a_dropped_pair_freed :
  assert property (@(posedge clk) !rst_n || !armed || (!(landed && landed_dst) ||
      pair_state[landed_entry] == (landed_closed ? PAIR_FREE : PAIR_FULL)))
  else $error("store entry %0d of a closed job kept after its pair landed", landed_entry);

  // A full entry holds the two beats of one pair.
  a_full_entry_one_pair :
  assert property (@(posedge clk) !rst_n || !armed || full_one_pair == '1)
  else $error("a full store entry holds beats of two pairs");

  // The page sequencer launches only from a pair read for its own head job, at the head's
  // beat of both tables, whatever tags earlier jobs had.
  a_pair_of_head_job :
  assert property (@(posedge clk) !rst_n || !armed || (!launch ||
      (entry_seq[current_index] == head_seq &&
       src_landed_addr[current_index] == head_job.src_table + ADDR_W'({head_beat, 6'b0}) &&
       dst_landed_addr[current_index] == head_job.dst_table + ADDR_W'({head_beat, 6'b0}))))
  else $error("page launched from a pair not read for the head job's current beat");

  // COVER
  c_desc_reads_eight :
  cover property (@(posedge clk) rst_n && armed && desc_outstanding == DESC_COUNT_W'(DESC_READS));

  c_table_pairs_four :
  cover property (@(posedge clk) rst_n && armed &&
      table_outstanding == TABLE_COUNT_W'(2 * TABLE_PAIRS));

  c_pair_store_full :
  cover property (@(posedge clk) rst_n && armed && held_entries == PAIR_ENTRIES);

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
    .buffer_reader_table      (buffer_reader_table),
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
    .reader_fe_idle           (reader_fe_idle),
    .table_req_taken          (table_req_taken),
    .table_req_second         (table_req_second),
    .request_entry            (u_table.request_entry),
    .pair_state               (u_table.pair_state),
    .pair_drop                (u_table.pair_drop),
    .pair_job                 (u_table.pair_job),
    .pair_beat                (u_table.pair_beat),
    .src_data                 (u_table.src_data),
    .dst_data                 (u_table.dst_data),
    .current                  (u_table.current),
    .head_valid               (head_valid),
    .head_job                 (head_job),
    .head_beat                (head_beat),
    .head_pop                 (head_pop),
    .head_closing             (head_closing),
    .launch                   (u_pages.launch)
);
