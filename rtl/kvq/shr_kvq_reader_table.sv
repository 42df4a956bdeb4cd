// Dispatched jobs in order and the block-table queue: beat pairs read ahead into a pair store.
module shr_kvq_reader_table
  import shr_kvq_pkg::*;
  import shr_kvq_reader_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DISPATCH
    input  logic     fe_reader_job_valid,
    output logic     reader_fe_job_ready,
    input  kvq_job_t fe_reader_job,

    // HEAD JOB TO THE PAGE SEQUENCER
    output logic        head_valid,
    output kvq_job_t    head_job,
    input  logic        head_pop,
    input  logic        head_closing,     // head job failed or stopped: drop its pairs
    input  table_beat_t head_beat,        // beat of the next page to launch
    output logic        head_tables_busy, // a pair of the head job is still held or read

    // HEAD BEAT PAIR
    output logic  pair_valid,
    output data_t pair_src_data,
    output resp_t pair_src_resp,
    output data_t pair_dst_data,
    output resp_t pair_dst_resp,
    input  logic  pair_pop,

    // READS
    output logic  table_req_valid,
    output logic  table_req_second,  // destination read of a pair whose source read is taken
    output addr_t table_req_addr,
    input  logic  table_req_taken,

    input logic      buffer_reader_table_valid,
    input kvq_beat_t buffer_reader_table,

    // ERRORS AND STATUS
    output logic       reader_fe_err_valid,
    output err_event_t reader_fe_err,
    output logic       idle
);

  localparam int unsigned QUEUE_W = $clog2(JOBS);
  localparam int unsigned COUNT_W = QUEUE_W + 1;
  localparam int unsigned ENTRY_COUNT_W = $clog2(PAIR_ENTRIES + 1);
  localparam int unsigned ORDER_W = $clog2(TABLE_PAIRS);

  // JOB QUEUE
  // Every dispatched job until its close, oldest first. The head is also kept in its own
  // register, loaded as the previous head leaves.
  kvq_job_t [JOBS-1:0] queue;
  logic [QUEUE_W-1:0] queue_head;
  logic [QUEUE_W-1:0] queue_tail;
  logic [COUNT_W-1:0] queue_count;
  logic [COUNT_W-1:0] queue_count_next;
  logic job_accept;

  assign job_accept = fe_reader_job_valid && reader_fe_job_ready;
  assign queue_count_next = queue_count + COUNT_W'(job_accept) - COUNT_W'(head_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head <= '0;
      queue_tail <= '0;
      queue_count <= '0;
      reader_fe_job_ready <= 1'b0;
    end else begin
      queue_count <= queue_count_next;
      reader_fe_job_ready <= queue_count_next < COUNT_W'(JOBS);
      if (job_accept) queue_tail <= queue_tail + 1'b1;
      if (head_pop) queue_head <= queue_head + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) queue[queue_tail] <= fe_reader_job;
  end

  // LOOKAHEAD OF LATER JOBS
  // Jobs behind the head get their first pair only, in dispatch order. ahead_count jobs behind
  // the head have had theirs chosen or need none.
  logic [COUNT_W-1:0] ahead_count;
  logic [QUEUE_W-1:0] ahead_index;
  job_t ahead_tag;
  status_t ahead_status;
  addr_t ahead_src_table;
  addr_t ahead_dst_table;
  logic ahead_valid;
  logic ahead_skip;
  logic ahead_request;
  logic ahead_step;
  logic [COUNT_W-1:0] ahead_after_step;

  assign ahead_index = queue_head + 1'b1 + QUEUE_W'(ahead_count);
  assign ahead_tag = queue[ahead_index].job;
  assign ahead_status = queue[ahead_index].status;
  assign ahead_src_table = queue[ahead_index].src_table;
  assign ahead_dst_table = queue[ahead_index].dst_table;
  assign ahead_valid = ahead_count + 1'b1 < queue_count;
  assign ahead_step = ahead_skip || ahead_request;
  assign ahead_after_step = ahead_count + COUNT_W'(ahead_step);

  // The job's readiness is registered, and left low for a cycle after the position moves.
  logic ahead_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_count <= '0;
      ahead_ready <= 1'b0;
      ahead_skip  <= 1'b0;
    end else begin
      if (head_pop && ahead_after_step != '0) ahead_count <= ahead_after_step - 1'b1;
      else if (!head_pop) ahead_count <= ahead_after_step;
      ahead_ready <= ahead_valid && ahead_status == STATUS_OK && !ahead_step && !head_pop;
      ahead_skip  <= ahead_valid && ahead_status != STATUS_OK && !ahead_step && !head_pop;
    end
  end

  // HEAD JOB
  table_beat_t head_last_beat;  // beat holding entry n - 1
  table_beat_t head_next_beat;  // next pair of the head job to read
  logic head_wants;  // the head job has a beat to read within its window
  logic head_request;
  logic head_from_queue;
  logic head_from_input;
  kvq_job_t head_load_job;
  logic head_first_chosen;  // the new head's first pair is already chosen

  assign head_from_queue = head_pop && queue_count > COUNT_W'(1);
  assign head_from_input = job_accept && (queue_count == '0 ||
      (head_pop && queue_count == COUNT_W'(1)));
  assign head_load_job = head_from_queue ? queue[queue_head+1'b1] : fe_reader_job;
  assign head_first_chosen = head_from_queue && (ahead_count != '0 || ahead_step);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_next_beat <= '0;
    end else begin
      head_valid <= queue_count_next != '0;
      if (head_from_queue || head_from_input) begin
        head_next_beat <= head_first_chosen ? table_beat_t'(1) : '0;
      end else if (head_request) begin
        head_next_beat <= head_next_beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_queue || head_from_input) begin
      head_job <= head_load_job;
      head_last_beat <= table_beat_t'((head_load_job.pages - 1'b1) >> 4);
    end
  end

  // PAIR STORE
  pair_state_e [PAIR_ENTRIES-1:0] pair_state;
  logic [PAIR_ENTRIES-1:0] pair_drop;  // its job closed early: discard the beats
  job_t [PAIR_ENTRIES-1:0] pair_job;
  table_beat_t [PAIR_ENTRIES-1:0] pair_beat;
  data_t [PAIR_ENTRIES-1:0] src_data;
  data_t [PAIR_ENTRIES-1:0] dst_data;
  resp_t [PAIR_ENTRIES-1:0] src_resp;
  resp_t [PAIR_ENTRIES-1:0] dst_resp;

  logic [ENTRY_COUNT_W-1:0] free_count;
  logic [ENTRY_COUNT_W-1:0] flight_count;
  pair_index_t free_index;
  logic [PAIR_ENTRIES-1:0] head_owned;
  logic [PAIR_ENTRIES-1:0] closing_owned;

  always_comb begin
    free_count   = '0;
    flight_count = '0;
    free_index   = '0;
    for (int entry = PAIR_ENTRIES - 1; entry >= 0; entry--) begin
      if (pair_state[entry] == PAIR_FREE) begin
        free_count = free_count + 1'b1;
        free_index = pair_index_t'(entry);
      end
      if (pair_state[entry] == PAIR_PENDING || pair_state[entry] == PAIR_FLIGHT) begin
        flight_count = flight_count + 1'b1;
      end
    end
  end

  for (genvar entry = 0; entry < PAIR_ENTRIES; entry++) begin : g_owned
    assign head_owned[entry] = head_valid && pair_state[entry] != PAIR_FREE &&
        pair_job[entry] == head_job.job;
    assign closing_owned[entry] = head_owned[entry] && head_closing;
  end

  assign head_tables_busy = |head_owned;

  // CHOICE OF THE NEXT PAIR
  // The head job reads one pair past the beat it consumes and goes first. A later job's first
  // pair needs two free entries, so one is always left for the head job's next beat.
  // The head job's window is registered and left low for a cycle after each of its requests
  // and after the head changes, which never costs a request because the request register is
  // still busy then.
  logic request_free;
  logic choose;
  table_beat_t head_beat_ahead;

  assign head_beat_ahead = head_beat + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wants <= 1'b0;
    end else begin
      head_wants <= head_valid && head_job.status == STATUS_OK && !head_request && !head_pop &&
          head_next_beat <= head_last_beat &&
          (head_next_beat <= head_beat || head_next_beat == head_beat_ahead);
    end
  end

  assign request_free = !table_req_valid && flight_count < ENTRY_COUNT_W'(TABLE_PAIRS);
  assign head_request = request_free && head_wants && !head_closing && free_count != '0;
  assign ahead_request = request_free && !head_request && ahead_ready &&
      free_count >= ENTRY_COUNT_W'(2);
  assign choose = head_request || ahead_request;

  // REQUEST STAGE
  // The source and destination reads of a pair leave on consecutive AR slots, because the
  // arbiter takes the second read first. A pair whose job closes before its first read is
  // taken is never issued.
  pair_index_t request_entry;
  addr_t request_src_addr;
  addr_t request_dst_addr;
  logic request_cancel;
  logic request_closing;

  // Entry lookups compare the index with each entry, so that no index value
  // reads past the end of the five entries.
  always_comb begin
    request_closing = 1'b0;
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      if (request_entry == pair_index_t'(entry)) request_closing = closing_owned[entry];
    end
  end

  assign request_cancel = table_req_valid && !table_req_second && !table_req_taken &&
      request_closing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_req_valid  <= 1'b0;
      table_req_second <= 1'b0;
    end else begin
      if (choose) begin
        table_req_valid  <= 1'b1;
        table_req_second <= 1'b0;
      end else if (request_cancel || (table_req_taken && table_req_second)) begin
        table_req_valid  <= 1'b0;
        table_req_second <= 1'b0;
      end else if (table_req_taken) begin
        table_req_second <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (choose) begin
      request_entry <= free_index;
      if (head_request) begin
        request_src_addr <= head_job.src_table + ADDR_W'({head_next_beat, 6'b0});
        request_dst_addr <= head_job.dst_table + ADDR_W'({head_next_beat, 6'b0});
      end else begin
        request_src_addr <= ahead_src_table;
        request_dst_addr <= ahead_dst_table;
      end
    end
  end

  assign table_req_addr = table_req_second ? request_dst_addr : request_src_addr;

  // BEATS IN ISSUE ORDER
  // Each pair taken pushes its entry and addresses; the source beat and then the
  // destination beat of the oldest pair land in that entry.
  typedef struct packed {
    pair_index_t entry;
    addr_t src_addr;
    addr_t dst_addr;
  } order_t;

  order_t [TABLE_PAIRS-1:0] pair_order;
  logic [ORDER_W-1:0] order_head;
  logic [ORDER_W-1:0] order_tail;
  order_t arrival;
  logic arrival_is_dst;
  logic beat_arrival;
  logic pair_issue;
  logic pair_landed;

  assign pair_issue = table_req_taken && !table_req_second;
  assign beat_arrival = buffer_reader_table_valid;
  assign arrival = pair_order[order_head];
  assign pair_landed = beat_arrival && arrival_is_dst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_head <= '0;
      order_tail <= '0;
      arrival_is_dst <= 1'b0;
    end else begin
      if (pair_issue) order_tail <= order_tail + 1'b1;
      if (pair_landed) order_head <= order_head + 1'b1;
      if (beat_arrival) arrival_is_dst <= !arrival_is_dst;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_issue) begin
      pair_order[order_tail] <= '{
          entry: request_entry,
          src_addr: request_src_addr,
          dst_addr: request_dst_addr
      };
    end
  end

  // HEAD PAIR
  // The page sequencer takes the entry of the head job and the beat it consumes. The match is
  // registered and is left out for a cycle after a pair or the head leaves.
  logic [PAIR_ENTRIES-1:0] current_match;
  logic [PAIR_ENTRIES-1:0] current;

  for (genvar entry = 0; entry < PAIR_ENTRIES; entry++) begin : g_match
    assign current_match[entry] = head_owned[entry] && pair_state[entry] == PAIR_FULL &&
        !pair_drop[entry] && pair_beat[entry] == head_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) current <= '0;
    else if (pair_pop || head_pop) current <= '0;
    else current <= current_match;
  end

  always_comb begin
    pair_src_data = '0;
    pair_src_resp = '0;
    pair_dst_data = '0;
    pair_dst_resp = '0;
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      if (current[entry]) begin
        pair_src_data = pair_src_data | src_data[entry];
        pair_src_resp = pair_src_resp | src_resp[entry];
        pair_dst_data = pair_dst_data | dst_data[entry];
        pair_dst_resp = pair_dst_resp | dst_resp[entry];
      end
    end
  end

  assign pair_valid = |current;

  // ENTRY STATE
  // A closing head job marks its entries dropped. A held one is freed at once and one in
  // flight when its destination beat lands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_state <= '{default: PAIR_FREE};
      pair_drop  <= '0;
    end else begin
      for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
        if (closing_owned[entry]) pair_drop[entry] <= 1'b1;

        unique case (pair_state[entry])
          PAIR_FREE: begin
            if (choose && free_index == pair_index_t'(entry)) begin
              pair_state[entry] <= PAIR_PENDING;
              pair_drop[entry]  <= 1'b0;
            end
          end
          PAIR_PENDING: begin
            if (request_cancel && request_entry == pair_index_t'(entry)) begin
              pair_state[entry] <= PAIR_FREE;
            end else if (pair_issue && request_entry == pair_index_t'(entry)) begin
              pair_state[entry] <= PAIR_FLIGHT;
            end
          end
          PAIR_FLIGHT: begin
            if (pair_landed && arrival.entry == pair_index_t'(entry)) begin
              pair_state[entry] <= pair_drop[entry] || closing_owned[entry] ? PAIR_FREE : PAIR_FULL;
            end
          end
          PAIR_FULL: begin
            if (closing_owned[entry] || pair_drop[entry] || (pair_pop && current[entry])) begin
              pair_state[entry] <= PAIR_FREE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      if (choose && free_index == pair_index_t'(entry)) begin
        pair_job[entry]  <= head_request ? head_job.job : ahead_tag;
        pair_beat[entry] <= head_request ? head_next_beat : '0;
      end
    end
  end

  // Separate source and destination arrays keep each at 2,560 bits.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      if (beat_arrival && !arrival_is_dst && arrival.entry == pair_index_t'(entry)) begin
        src_data[entry] <= buffer_reader_table.data;
        src_resp[entry] <= buffer_reader_table.resp;
      end
      if (beat_arrival && arrival_is_dst && arrival.entry == pair_index_t'(entry)) begin
        dst_data[entry] <= buffer_reader_table.data;
        dst_resp[entry] <= buffer_reader_table.resp;
      end
    end
  end

  // ERROR EVENTS
  // Every failing beat is reported, also one of a dropped pair, with the job that read it.
  job_t arrival_job;

  always_comb begin
    arrival_job = '0;
    for (int entry = 0; entry < PAIR_ENTRIES; entry++) begin
      if (arrival.entry == pair_index_t'(entry)) arrival_job = pair_job[entry];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_fe_err_valid <= 1'b0;
    end else begin
      reader_fe_err_valid <= beat_arrival && buffer_reader_table.resp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_arrival && buffer_reader_table.resp[1]) begin
      reader_fe_err <= '{
          write: 1'b0,
          resp: buffer_reader_table.resp,
          job: arrival_job,
          source: arrival_is_dst ? RCLASS_DST_TABLE : RCLASS_SRC_TABLE,
          addr: arrival_is_dst ? arrival.dst_addr : arrival.src_addr
      };
    end
  end

  assign idle = queue_count == '0 && !table_req_valid && free_count == ENTRY_COUNT_W'(PAIR_ENTRIES);

endmodule
