// Dispatched jobs and the block-table lookahead: one beat pair ahead, one read in flight.
module shr_kvq_reader_table
  import shr_kvq_pkg::*;
#(
    localparam int unsigned BEAT_INDEX_W = PAGES_W - 4
) (
    input logic clk,
    input logic rst_n,

    // DISPATCH
    input  logic     fe_reader_job_valid,
    output logic     reader_fe_job_ready,
    input  kvq_job_t fe_reader_job,

    // HEAD JOB TO THE PAGE SEQUENCER
    output logic     head_valid,
    output kvq_job_t head_job,
    input  logic     head_pop,
    input  logic     head_closing,     // head job failed or stopped: drop its table beats
    output logic     head_tables_busy, // a table beat pair of the head job is still held or read

    // HEAD BEAT PAIR
    output logic  pair_valid,
    output data_t pair_src_data,
    output resp_t pair_src_resp,
    output data_t pair_dst_data,
    output resp_t pair_dst_resp,
    input  logic  pair_pop,

    // READS
    output logic  table_req_valid,
    output addr_t table_req_addr,
    input  logic  table_req_taken,

    input logic      buffer_reader_table_valid,
    input kvq_beat_t buffer_reader_table,

    // ERRORS AND STATUS
    output logic       reader_fe_err_valid,
    output err_event_t reader_fe_err,
    output logic       idle
);

  localparam int unsigned JOB_SLOTS = 2;
  localparam int unsigned PAIRS = 2;

  typedef enum logic [2:0] {
    FETCH_IDLE     = 3'd0,
    FETCH_ADDRESS  = 3'd1,
    FETCH_SRC_REQ  = 3'd2,
    FETCH_SRC_WAIT = 3'd3,
    FETCH_DST_REQ  = 3'd4,
    FETCH_DST_WAIT = 3'd5
  } fetch_e;

  typedef enum logic [1:0] {
    PAIR_FREE  = 2'd0,
    PAIR_FETCH = 2'd1,
    PAIR_FULL  = 2'd2
  } pair_e;

  typedef struct packed {
    logic valid;
    kvq_job_t job;
    logic [BEAT_INDEX_W-1:0] last_beat;  // beat holding entry n - 1
    logic [BEAT_INDEX_W-1:0] next_beat;  // next beat pair to read
    logic fetched;  // every beat pair read or none needed
  } job_slot_t;

  typedef struct packed {
    pair_e state;
    logic  drop;   // its job closed early
    job_t  job;
  } pair_tag_t;

  // JOB QUEUE
  // Slot 0 is the head; the lookahead reads for slot 1 once slot 0 needs no more beats.
  job_slot_t [JOB_SLOTS-1:0] jobs;
  logic job_accept;
  logic [1:0] job_count_next;
  logic fetch_start;
  logic fetch_on_next;
  job_slot_t fetch_slot;

  assign job_accept = fe_reader_job_valid && reader_fe_job_ready;
  assign job_count_next = 2'(jobs[0].valid) + 2'(jobs[1].valid) + 2'(job_accept) - 2'(head_pop);

  assign fetch_on_next = jobs[0].fetched;
  assign fetch_slot = fetch_on_next ? jobs[1] : jobs[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs <= '0;
      reader_fe_job_ready <= 1'b0;
    end else begin
      reader_fe_job_ready <= job_count_next < 2'(JOB_SLOTS);

      if (fetch_start) begin
        jobs[fetch_on_next].next_beat <= fetch_slot.next_beat + 1'b1;
        if (fetch_slot.next_beat == fetch_slot.last_beat) jobs[fetch_on_next].fetched <= 1'b1;
      end

      if (head_pop) begin
        jobs[0] <= jobs[1];
        jobs[1].valid <= 1'b0;
        if (fetch_start && fetch_on_next) begin
          jobs[0].next_beat <= jobs[1].next_beat + 1'b1;
          if (jobs[1].next_beat == jobs[1].last_beat) jobs[0].fetched <= 1'b1;
        end
      end

      if (job_accept) begin
        if (!jobs[0].valid || (head_pop && !jobs[1].valid)) begin
          jobs[0] <= '{
              valid: 1'b1,
              job: fe_reader_job,
              last_beat: BEAT_INDEX_W'((fe_reader_job.pages - 1'b1) >> 4),
              next_beat: '0,
              fetched: fe_reader_job.status != STATUS_OK
          };
        end else begin
          jobs[1] <= '{
              valid: 1'b1,
              job: fe_reader_job,
              last_beat: BEAT_INDEX_W'((fe_reader_job.pages - 1'b1) >> 4),
              next_beat: '0,
              fetched: fe_reader_job.status != STATUS_OK
          };
        end
      end
    end
  end

  assign head_valid = jobs[0].valid;
  assign head_job   = jobs[0].job;

  // BEAT PAIRS
  pair_tag_t [PAIRS-1:0] pairs;
  data_t [PAIRS-1:0] src_data;
  data_t [PAIRS-1:0] dst_data;
  resp_t [PAIRS-1:0] src_resp;
  resp_t [PAIRS-1:0] dst_resp;
  logic write_pair;
  logic read_pair;
  logic drop_head;

  fetch_e fetch_state;
  addr_t src_addr;
  addr_t dst_addr;
  logic beat_arrival;
  logic beat_is_src;

  assign beat_arrival = buffer_reader_table_valid;
  assign beat_is_src = fetch_state == FETCH_SRC_WAIT;

  // A head job that is closing takes no new reads; one already started still completes.
  assign fetch_start = fetch_state == FETCH_IDLE && fetch_slot.valid && !fetch_slot.fetched &&
      pairs[write_pair].state == PAIR_FREE && !(head_closing && !fetch_on_next);

  assign pair_valid = pairs[read_pair].state == PAIR_FULL && !pairs[read_pair].drop;
  assign drop_head = pairs[read_pair].state == PAIR_FULL && pairs[read_pair].drop;
  assign pair_src_data = src_data[read_pair];
  assign pair_src_resp = src_resp[read_pair];
  assign pair_dst_data = dst_data[read_pair];
  assign pair_dst_resp = dst_resp[read_pair];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pairs <= '0;
      write_pair <= 1'b0;
      read_pair <= 1'b0;
      fetch_state <= FETCH_IDLE;
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        if (head_closing && head_valid && pairs[pair].state != PAIR_FREE &&
            pairs[pair].job == head_job.job) begin
          pairs[pair].drop <= 1'b1;
        end
      end

      if (pair_pop || drop_head) begin
        pairs[read_pair].state <= PAIR_FREE;
        read_pair <= !read_pair;
      end

      unique case (fetch_state)
        FETCH_IDLE: begin
          if (fetch_start) begin
            pairs[write_pair] <= '{state: PAIR_FETCH, drop: 1'b0, job: fetch_slot.job.job};
            fetch_state <= FETCH_ADDRESS;
          end
        end
        FETCH_ADDRESS: fetch_state <= FETCH_SRC_REQ;
        FETCH_SRC_REQ: if (table_req_taken) fetch_state <= FETCH_SRC_WAIT;
        FETCH_SRC_WAIT: begin
          if (beat_arrival) begin
            // The second read of a dropped pair is not made.
            if (pairs[write_pair].drop ||
                (head_closing && head_valid && pairs[write_pair].job == head_job.job)) begin
              pairs[write_pair].state <= PAIR_FULL;
              write_pair <= !write_pair;
              fetch_state <= FETCH_IDLE;
            end else begin
              fetch_state <= FETCH_DST_REQ;
            end
          end
        end
        FETCH_DST_REQ: if (table_req_taken) fetch_state <= FETCH_DST_WAIT;
        FETCH_DST_WAIT: begin
          if (beat_arrival) begin
            pairs[write_pair].state <= PAIR_FULL;
            write_pair <= !write_pair;
            fetch_state <= FETCH_IDLE;
          end
        end
        default: fetch_state <= FETCH_IDLE;
      endcase
    end
  end

  // Beat pair addresses, added in the cycle after the job is chosen
  addr_t src_table;
  addr_t dst_table;
  logic [BEAT_INDEX_W-1:0] beat;

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      src_table <= fetch_slot.job.src_table;
      dst_table <= fetch_slot.job.dst_table;
      beat <= fetch_slot.next_beat;
    end
    if (fetch_state == FETCH_ADDRESS) begin
      src_addr <= src_table + ADDR_W'({beat, 6'b0});
      dst_addr <= dst_table + ADDR_W'({beat, 6'b0});
    end
  end

  // Beat storage
  always_ff @(posedge clk) begin
    if (beat_arrival && beat_is_src) begin
      src_data[write_pair] <= buffer_reader_table.data;
      src_resp[write_pair] <= buffer_reader_table.resp;
    end
    if (beat_arrival && !beat_is_src) begin
      dst_data[write_pair] <= buffer_reader_table.data;
      dst_resp[write_pair] <= buffer_reader_table.resp;
    end
  end

  assign table_req_valid = fetch_state == FETCH_SRC_REQ || fetch_state == FETCH_DST_REQ;
  assign table_req_addr  = fetch_state == FETCH_SRC_REQ ? src_addr : dst_addr;

  // The close of the head job waits until no pair of it is held or being read.
  always_comb begin
    head_tables_busy = 1'b0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (pairs[pair].state != PAIR_FREE && pairs[pair].job == head_job.job) begin
        head_tables_busy = 1'b1;
      end
    end
  end

  // ERROR EVENTS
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
          job: pairs[write_pair].job,
          source: beat_is_src ? RCLASS_SRC_TABLE : RCLASS_DST_TABLE,
          addr: beat_is_src ? src_addr : dst_addr
      };
    end
  end

  assign idle = !jobs[0].valid && !jobs[1].valid && fetch_state == FETCH_IDLE &&
      pairs[0].state == PAIR_FREE && pairs[1].state == PAIR_FREE;

endmodule
