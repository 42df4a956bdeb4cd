// Page walker: issue order of every read of a job, forced pages and the append read-modify-write.
module shr_walker
  import shr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOBS
    input  logic                   fe_walker_dispatch_valid,
    output logic                   walker_fe_dispatch_ready,
    input  job_t                   fe_walker_dispatch_job,
    input  job_params_t [JOBS-1:0] fe_all_job_params,
    output logic                   walker_fe_done_valid,
    output done_t                  walker_fe_done,
    output logic                   walker_fe_pass1,
    output logic                   walker_fe_pass2,

    // READ REQUESTS
    output logic    walker_axi_rd_valid,
    input  logic    axi_walker_rd_ready,
    output rd_req_t walker_axi_rd_req,
    input  logic    axi_walker_rd_error_valid,
    input  job_t    axi_walker_rd_error_job,

    // BLOCK-TABLE AND APPEND BEATS
    input  logic    axi_walker_beat_valid,
    output logic    walker_axi_beat_ready,
    input  stream_t axi_walker_beat,

    // SELECTED PAGES
    input  logic  topk_walker_scan_valid,
    output logic  walker_topk_scan_ready,
    input  scan_t topk_walker_scan,

    // SUMMARY WRITES
    output logic     walker_axi_summary_wr_valid,
    input  logic     axi_walker_summary_wr_ready,
    output wr_beat_t walker_axi_summary_wr,
    input  logic     axi_walker_summary_b_valid,
    input  resp_t    axi_walker_summary_b_resp,

    // PAGE-LIST WRITES
    output logic     walker_axi_list_wr_valid,
    input  logic     axi_walker_list_wr_ready,
    output wr_beat_t walker_axi_list_wr,
    input  logic     axi_walker_list_b_valid,
    input  resp_t    axi_walker_list_b_resp
);

  localparam int unsigned FRAME_SLOTS = 8;  // pass-2 frame queue
  localparam int unsigned SLOT_BITS = $clog2(FRAME_SLOTS);
  localparam int unsigned PTR_BITS = SLOT_BITS + 1;
  localparam int unsigned FRAME_HI_BITS = ADDR_W - 9;  // frame addresses in 512-byte units
  localparam int unsigned BT_GROUP_BITS = PAGE_W - 6;
  localparam int unsigned BT_BEAT_BITS = PAGE_W - 4;
  localparam int unsigned ENTRY_BITS = 32;
  localparam int unsigned FRAME_UNITS = FRAME_BYTES / 512;
  // Open selection streams: the four tags, the end markers that the multiply array's score queue
  // can hold, the selector's own job with its output flop, and the two items of the scan buffer.
  localparam int unsigned SCORE_QUEUE_DEPTH = 5;
  localparam int unsigned STREAMS_MAX = JOBS + SCORE_QUEUE_DEPTH + 3;
  localparam int unsigned STREAM_COUNT_BITS = $clog2(STREAMS_MAX + 1);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_PREP,
    ST_QUERY,
    ST_PASS1,
    ST_PASS2,
    ST_APP_BT,
    ST_APP_FRAME,
    ST_APP_KEY,
    ST_APP_SUM,
    ST_DRAIN,
    ST_END
  } state_e;

  typedef enum logic [1:0] {
    PROD_FIRST,
    PROD_SCAN,
    PROD_TAIL,
    PROD_DONE
  } prod_e;

  function automatic logic [ENTRY_BITS-1:0] entry_of(input data_t data, input logic [3:0] index);
    return data[index*ENTRY_BITS+:ENTRY_BITS];
  endfunction

  // JOB STATE
  state_e state_q;
  state_e state_next;
  job_t job_q;
  // The selector, softmax and output units read k, L and the output address themselves.
  /* verilator lint_off UNUSEDSIGNAL */
  job_params_t params_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_append;
  logic issuing;
  logic abort_q;
  logic abort_event;
  status_t status_q;
  logic fault_event;
  logic [FRAME_HI_BITS-1:0] pool_hi_q;
  logic [FRAME_HI_BITS:0] pool_end_hi_q;
  page_t last_page_q;
  page_t last_scored_q;
  logic [BT_BEAT_BITS-1:0] bt_last_beat_q;

  // READ ISSUE
  logic issue_free;
  logic rd_take;
  logic query_issue;
  logic p1_bt_issue;
  logic p1_sum_issue;
  logic kv_issue;
  logic app_bt_issue;
  logic app_key_issue;
  logic app_sum_issue;
  logic end_issue;

  // STREAM AND SCAN INPUTS
  logic beat_valid;
  logic beat_pop;
  stream_t beat_head;
  logic beat_is_merge;
  logic beat_current;
  logic merge_beat_ready;
  logic scan_valid;
  logic scan_pop;
  scan_t scan_head;
  logic scan_live;
  logic scan_drop;
  logic scan_take;
  logic [STREAM_COUNT_BITS-1:0] scan_open_q;
  logic scan_turn;
  logic scan_opens;
  logic scan_closes;

  // QUERY
  logic [2:0] query_head_q;

  // PASS 1
  logic p1_group_ok;
  logic [BT_GROUP_BITS:0] p1_group_q;
  logic [BT_BEAT_BITS-1:0] p1_beats_left;
  page_t p1_fetch_page_q;
  logic p1_fetch;
  logic [31:0] p1_fetch_frame;
  logic p1_bt_write;
  logic [2:0] p1_bt_write_beat;
  logic p1_sum_ready;
  logic p1_sum_last;

  // PASS 2 PRODUCER
  prod_e prod_q;
  page_t prod_page_q;
  logic [BT_BEAT_BITS-1:0] prev_line_q;
  logic first_line_q;
  logic cand_valid;
  page_t cand_page;
  logic cand_last;
  logic cand_new_line;
  logic produce;
  logic p2_bt_write;

  // PASS 2 K AND V
  logic [2:0] kv_part_q;
  logic key_all_q;
  logic value_turn;
  logic key_ok;
  logic key_fault_event;
  logic fq_space;
  logic fq_conv_valid;
  logic fq_conv_ready;
  logic [31:0] fq_conv_frame;
  logic [SLOT_BITS-1:0] fq_conv_slot;
  logic fq_key_valid;
  logic [FRAME_HI_BITS-1:0] fq_key_frame_hi;
  logic fq_key_fault;
  page_t fq_key_page;
  logic fq_key_last;
  logic [4:0] fq_key_tokens;
  logic [FRAME_HI_BITS-1:0] fq_value_frame_hi;
  page_t fq_value_page;
  logic fq_value_last;
  logic [4:0] fq_value_tokens;
  logic [PTR_BITS-1:0] fq_key_lead;
  logic fq_clear;

  // FRAME ADDRESSES
  logic addr_in_valid;
  logic addr_in_ready;
  logic [31:0] addr_in_frame;
  page_t addr_in_tag;
  logic addr_out_valid;
  logic addr_out_ready;
  logic [FRAME_HI_BITS-1:0] addr_out_frame_hi;
  logic addr_out_fault;
  page_t addr_out_tag;

  // APPEND
  logic [31:0] app_frame_q;
  logic app_frame_valid_q;
  logic app_bt_write;
  logic [FRAME_HI_BITS-1:0] app_frame_hi_q;

  // HAZARD TABLE
  logic [JOBS-1:0][FRAME_HI_BITS-1:0] hazard_frame_hi_q;
  logic hazard_clear_valid;
  job_t hazard_clear_job;
  logic p1_sum_hazard;
  logic app_sum_hazard;

  // PAGE LIST
  logic list_start;
  logic list_page_ready;
  logic list_idle;
  logic list_failed;
  status_t list_fail_status;

  assign is_append = params_q.opcode == OP_APPEND;
  assign issuing = state_q inside {ST_QUERY, ST_PASS1, ST_PASS2, ST_APP_BT, ST_APP_FRAME,
                                   ST_APP_KEY, ST_APP_SUM};

  // INPUT BUFFERS
  localparam int unsigned STREAM_BITS = $bits(stream_t);
  localparam int unsigned SCAN_BITS = $bits(scan_t);

  logic [STREAM_BITS-1:0] beat_head_bits;
  logic [  SCAN_BITS-1:0] scan_head_bits;

  shr_walker_skid #(
      .WIDTH(STREAM_BITS)
  ) u_beat_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(axi_walker_beat_valid),
      .push_ready(walker_axi_beat_ready),
      .push_data (axi_walker_beat),
      .pop_valid (beat_valid),
      .pop_ready (beat_pop),
      .pop_data  (beat_head_bits)
  );

  shr_walker_skid #(
      .WIDTH(SCAN_BITS)
  ) u_scan_skid (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(topk_walker_scan_valid),
      .push_ready(walker_topk_scan_ready),
      .push_data (topk_walker_scan),
      .pop_valid (scan_valid),
      .pop_ready (scan_pop),
      .pop_data  (scan_head_bits)
  );

  assign beat_head = stream_t'(beat_head_bits);
  assign scan_head = scan_t'(scan_head_bits);

  // BEAT ROUTING
  // Beats of a job that is no longer being issued, or that has failed, are dropped.
  assign beat_is_merge = beat_head.tag.cls inside {CLASS_APPEND_KEY, CLASS_APPEND_SUMMARY,
                                                   CLASS_END_APPEND};
  assign beat_current = beat_head.tag.job == job_q && issuing && !abort_q && !beat_head.error;
  assign beat_pop = beat_valid && (!beat_is_merge || merge_beat_ready);
  assign p1_bt_write = beat_valid && beat_current && state_q == ST_PASS1 &&
      beat_head.tag.cls == CLASS_BT_PASS1;
  assign p1_bt_write_beat = {beat_head.tag.part[0], beat_head.beat[1:0]};
  assign p2_bt_write = beat_valid && beat_current && state_q == ST_PASS2 &&
      beat_head.tag.cls == CLASS_BT_PASS2;
  assign app_bt_write = beat_valid && beat_current && state_q == ST_APP_FRAME &&
      beat_head.tag.cls == CLASS_BT_APPEND;

  // SCAN ROUTING
  // A selector item for the live pass-2 job waits for the producer, every other item is dropped.
  assign scan_live = scan_turn && scan_head.job == job_q && !abort_q && !params_q.full_select &&
      !is_append && state_q inside {ST_QUERY, ST_PASS1, ST_PASS2};
  assign scan_drop = scan_valid && !scan_live;

  // SELECTION STREAMS
  // Every attend job gets one selection stream, closed by its only item with last set, which for
  // a full-select job is the abort item. A failed job's stream can outlast its record, and so the
  // release of its tag, so the live job takes items only once every earlier stream has closed.
  assign scan_opens = state_q == ST_PREP && !is_append;
  assign scan_closes = scan_pop && scan_head.last;
  assign scan_turn = scan_open_q == STREAM_COUNT_BITS'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_open_q <= '0;
    end else if (scan_opens != scan_closes) begin
      scan_open_q <= scan_opens ? scan_open_q + STREAM_COUNT_BITS'(1) :
          scan_open_q - STREAM_COUNT_BITS'(1);
    end
  end

  // FAILURES
  assign key_fault_event = state_q == ST_PASS2 && !abort_q && !value_turn && fq_key_valid &&
      !key_all_q && kv_part_q == 3'd0 && fq_key_fault;
  assign fault_event = key_fault_event ||
      (addr_out_valid && addr_out_fault && !abort_q &&
       state_q inside {ST_PASS1, ST_APP_FRAME});
  assign abort_event = issuing && (fault_event ||
      (axi_walker_rd_error_valid && axi_walker_rd_error_job == job_q) ||
      (beat_valid && beat_head.error && beat_head.tag.job == job_q) ||
      list_failed);

  // ISSUE SELECT
  assign rd_take = walker_axi_rd_valid && axi_walker_rd_ready;

  assign p1_sum_ready = addr_out_valid && !addr_out_fault && !p1_sum_hazard;
  assign p1_sum_last = addr_out_tag == last_scored_q;

  assign value_turn = fq_key_lead == PTR_BITS'(2) || (key_all_q && fq_key_lead != '0);
  assign key_ok = fq_key_valid && !key_all_q && !(kv_part_q == 3'd0 && fq_key_fault);

  shr_walker_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .job                (job_q),
      .stop               (abort_q),
      .status             (status_q),
      .is_append          (is_append),
      .query_base         (params_q.query),
      .block_table        (params_q.block_table),
      .append_page        (params_q.append_page),
      .append_slot        (params_q.append_slot),
      .query_turn         (state_q == ST_QUERY),
      .pass1_turn         (state_q == ST_PASS1),
      .pass2_turn         (state_q == ST_PASS2),
      .append_line_turn   (state_q == ST_APP_BT),
      .append_key_turn    (state_q == ST_APP_KEY),
      .append_summary_turn(state_q == ST_APP_SUM),
      .end_turn           (state_q == ST_END),
      .query_head         (query_head_q),
      .group_ok           (p1_group_ok),
      .group              (p1_group_q),
      .group_beats_left   (p1_beats_left),
      .summary_ready      (p1_sum_ready),
      .summary_frame_hi   (addr_out_frame_hi),
      .summary_page       (addr_out_tag),
      .summary_last       (p1_sum_last),
      .line_ready         (produce && cand_new_line),
      .line_page          (cand_page),
      .value_turn         (value_turn),
      .key_ok             (key_ok),
      .part               (kv_part_q),
      .key_frame_hi       (fq_key_frame_hi),
      .key_page           (fq_key_page),
      .key_tokens         (fq_key_tokens),
      .value_frame_hi     (fq_value_frame_hi),
      .value_page         (fq_value_page),
      .value_tokens       (fq_value_tokens),
      .value_last         (fq_value_last),
      .append_frame_hi    (app_frame_hi_q),
      .append_hazard      (app_sum_hazard),
      .issue_free         (issue_free),
      .query_issue        (query_issue),
      .p1_bt_issue        (p1_bt_issue),
      .p1_sum_issue       (p1_sum_issue),
      .kv_issue           (kv_issue),
      .app_bt_issue       (app_bt_issue),
      .app_key_issue      (app_key_issue),
      .app_sum_issue      (app_sum_issue),
      .end_issue          (end_issue),
      .rd_valid           (walker_axi_rd_valid),
      .rd_ready           (axi_walker_rd_ready),
      .rd_req             (walker_axi_rd_req)
  );

  // JOB SEQUENCE
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      ST_IDLE: if (fe_walker_dispatch_valid && walker_fe_dispatch_ready) state_next = ST_LOAD;
      ST_LOAD: state_next = ST_PREP;
      ST_PREP: state_next = is_append ? ST_APP_BT : ST_QUERY;
      ST_QUERY:
      if (query_issue && query_head_q == params_q.heads - 3'd1) begin
        state_next = params_q.full_select ? ST_PASS2 : ST_PASS1;
      end
      ST_PASS1: if (p1_sum_issue && addr_out_tag == last_scored_q) state_next = ST_PASS2;
      ST_PASS2:
      if (kv_issue && value_turn && fq_value_last && kv_part_q == 3'd7) state_next = ST_DRAIN;
      ST_APP_BT: if (app_bt_issue) state_next = ST_APP_FRAME;
      ST_APP_FRAME: if (addr_out_valid && !addr_out_fault) state_next = ST_APP_KEY;
      ST_APP_KEY:
      if (app_key_issue) state_next = params_q.append_slot == 4'd0 ? ST_END : ST_APP_SUM;
      ST_APP_SUM: if (app_sum_issue) state_next = ST_END;
      ST_DRAIN: if (list_idle) state_next = ST_END;
      ST_END: if (end_issue) state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
    if (abort_q && issuing) state_next = ST_DRAIN;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      job_q <= '0;
      walker_fe_dispatch_ready <= 1'b0;
      abort_q <= 1'b0;
      status_q <= STATUS_OK;
    end else begin
      state_q <= state_next;
      walker_fe_dispatch_ready <= state_next == ST_IDLE;
      if (fe_walker_dispatch_valid && walker_fe_dispatch_ready) job_q <= fe_walker_dispatch_job;
      if (state_q == ST_LOAD) begin
        abort_q  <= 1'b0;
        status_q <= STATUS_OK;
      end else begin
        if (abort_event) abort_q <= 1'b1;
        if (status_q == STATUS_OK && fault_event && issuing) status_q <= STATUS_ADDRESS_FAULT;
        else if (status_q == STATUS_OK && list_failed && (issuing || state_q == ST_DRAIN)) begin
          status_q <= list_fail_status;
        end
      end
    end
  end

  // JOB PARAMETERS
  always_ff @(posedge clk) begin
    if (state_q == ST_LOAD) params_q <= fe_all_job_params[job_q];
    if (state_q == ST_PREP) begin
      pool_hi_q <= params_q.pool[ADDR_W-1:9];
      pool_end_hi_q <= {1'b0, params_q.pool[ADDR_W-1:9]} + (FRAME_HI_BITS + 1)'(FRAME_UNITS);
      last_page_q <= page_t'(params_q.pages - count_t'(1));
      last_scored_q <= page_t'(params_q.pages - count_t'(FORCED_PAGES));
      bt_last_beat_q <= BT_BEAT_BITS'((params_q.pages - count_t'(FORCED_PAGES)) >> 4);
    end
  end

  // QUERY HEAD
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      query_head_q <= '0;
    end else if (state_q == ST_PREP) begin
      query_head_q <= '0;
    end else if (query_issue) begin
      query_head_q <= query_head_q + 3'd1;
    end
  end

  // PASS-1 BLOCK TABLE
  shr_walker_pass1 u_pass1 (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (state_q == ST_PREP),
      .active          (state_q == ST_PASS1 && !abort_q),
      .last_scored     (last_scored_q),
      .last_beat       (bt_last_beat_q),
      .group_ok        (p1_group_ok),
      .group           (p1_group_q),
      .group_beats_left(p1_beats_left),
      .group_issue     (p1_bt_issue),
      .beat_valid      (p1_bt_write),
      .beat_index      (p1_bt_write_beat),
      .beat_data       (beat_head.data),
      .fetch_valid     (p1_fetch),
      .fetch_ready     (addr_in_ready),
      .fetch_frame     (p1_fetch_frame),
      .fetch_page      (p1_fetch_page_q)
  );

  // FRAME ADDRESS PIPELINE
  always_comb begin
    addr_in_valid = 1'b0;
    addr_in_frame = p1_fetch_frame;
    addr_in_tag = p1_fetch_page_q;
    addr_out_ready = 1'b1;
    fq_conv_ready = 1'b0;
    unique case (state_q)
      ST_PASS1: begin
        addr_in_valid  = p1_fetch;
        addr_out_ready = p1_sum_issue || addr_out_fault;
      end
      ST_PASS2: begin
        addr_in_valid = fq_conv_valid;
        addr_in_frame = fq_conv_frame;
        addr_in_tag   = page_t'(fq_conv_slot);
        fq_conv_ready = addr_in_ready;
      end
      ST_APP_FRAME: begin
        addr_in_valid = app_frame_valid_q;
        addr_in_frame = app_frame_q;
      end
      default: ;
    endcase
  end

  shr_walker_frame_addr #(
      .TAG_BITS(PAGE_W)
  ) u_frame_addr (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (state_q == ST_LOAD),
      .pool_hi     (pool_hi_q),
      .pool_end_hi (pool_end_hi_q),
      .in_valid    (addr_in_valid),
      .in_ready    (addr_in_ready),
      .in_frame    (addr_in_frame),
      .in_tag      (addr_in_tag),
      .out_valid   (addr_out_valid),
      .out_ready   (addr_out_ready),
      .out_frame_hi(addr_out_frame_hi),
      .out_fault   (addr_out_fault),
      .out_tag     (addr_out_tag)
  );

  // PASS-2 PAGE PRODUCER
  // Page 0, then the selector's pages, then the four most recent; or every page in order.
  always_comb begin
    cand_valid = 1'b0;
    cand_page  = prod_page_q;
    unique case (prod_q)
      PROD_FIRST: begin
        cand_valid = 1'b1;
        cand_page  = '0;
      end
      PROD_SCAN: begin
        cand_valid = scan_valid && scan_live && !scan_head.none;
        cand_page  = scan_head.page;
      end
      PROD_TAIL: cand_valid = 1'b1;
      default:   ;
    endcase
  end

  assign cand_last = cand_page == last_page_q;
  assign cand_new_line = first_line_q || cand_page[PAGE_W-1:4] != prev_line_q;
  assign produce = state_q == ST_PASS2 && !abort_q && cand_valid && fq_space &&
      (!params_q.page_list || list_page_ready) && (!cand_new_line || issue_free);
  assign scan_take = scan_valid && scan_live && state_q == ST_PASS2 && prod_q == PROD_SCAN &&
      (scan_head.none || produce);
  assign scan_pop = scan_drop || scan_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q <= PROD_DONE;
      prod_page_q <= '0;
      prev_line_q <= '0;
      first_line_q <= 1'b1;
    end else if (state_q == ST_PREP) begin
      prod_q <= params_q.full_select ? PROD_TAIL : PROD_FIRST;
      prod_page_q <= '0;
      first_line_q <= 1'b1;
    end else begin
      if (produce) begin
        prev_line_q  <= cand_page[PAGE_W-1:4];
        first_line_q <= 1'b0;
      end
      unique case (prod_q)
        PROD_FIRST: if (produce) prod_q <= PROD_SCAN;
        PROD_SCAN:
        if (scan_take && scan_head.last) begin
          prod_q <= PROD_TAIL;
          prod_page_q <= page_t'(params_q.pages - count_t'(4));
        end
        PROD_TAIL:
        if (produce) begin
          prod_page_q <= prod_page_q + page_t'(1);
          if (cand_last) prod_q <= PROD_DONE;
        end
        default: ;
      endcase
    end
  end

  // PASS-2 K AND V ORDER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kv_part_q <= '0;
      key_all_q <= 1'b0;
    end else if (state_q == ST_PREP) begin
      kv_part_q <= '0;
      key_all_q <= 1'b0;
    end else if (kv_issue) begin
      kv_part_q <= kv_part_q + 3'd1;
      if (!value_turn && kv_part_q == 3'd7 && fq_key_last) key_all_q <= 1'b1;
    end
  end

  assign fq_clear = state_q == ST_PREP;

  shr_walker_frame_queue #(
      .SLOTS(FRAME_SLOTS)
  ) u_frame_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (fq_clear),
      .alloc_valid   (produce),
      .alloc_page    (cand_page),
      .alloc_last    (cand_last),
      .alloc_tokens  (cand_last ? params_q.last_tokens : 5'(TOKENS)),
      .alloc_new_line(cand_new_line),
      .space         (fq_space),
      .beat_valid    (p2_bt_write),
      .beat_data     (beat_head.data),
      .conv_valid    (fq_conv_valid),
      .conv_ready    (fq_conv_ready),
      .conv_frame    (fq_conv_frame),
      .conv_slot     (fq_conv_slot),
      .wb_valid      (state_q == ST_PASS2 && addr_out_valid),
      .wb_slot       (addr_out_tag[SLOT_BITS-1:0]),
      .wb_frame_hi   (addr_out_frame_hi),
      .wb_fault      (addr_out_fault),
      .key_valid     (fq_key_valid),
      .key_frame_hi  (fq_key_frame_hi),
      .key_fault     (fq_key_fault),
      .key_page      (fq_key_page),
      .key_last      (fq_key_last),
      .key_tokens    (fq_key_tokens),
      .key_done      (kv_issue && !value_turn && kv_part_q == 3'd7),
      .value_frame_hi(fq_value_frame_hi),
      .value_page    (fq_value_page),
      .value_last    (fq_value_last),
      .value_tokens  (fq_value_tokens),
      .value_done    (kv_issue && value_turn && kv_part_q == 3'd7),
      .key_lead      (fq_key_lead)
  );

  // PAGE LIST
  assign list_start = state_q == ST_PREP;

  shr_walker_page_list u_page_list (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (list_start),
      .job        (job_q),
      .base       (params_q.page_list_addr),
      .stop       (abort_q),
      .page_valid (produce && params_q.page_list),
      .page_ready (list_page_ready),
      .page       (cand_page),
      .page_last  (cand_last),
      .wr_valid   (walker_axi_list_wr_valid),
      .wr_ready   (axi_walker_list_wr_ready),
      .wr         (walker_axi_list_wr),
      .b_valid    (axi_walker_list_b_valid),
      .b_resp     (axi_walker_list_b_resp),
      .idle       (list_idle),
      .failed     (list_failed),
      .fail_status(list_fail_status)
  );

  // APPEND FRAME
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_frame_valid_q <= 1'b0;
    end else if (state_q == ST_PREP) begin
      app_frame_valid_q <= 1'b0;
    end else if (app_bt_write) begin
      app_frame_valid_q <= 1'b1;
    end else if (addr_in_ready) begin
      app_frame_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (app_bt_write) app_frame_q <= entry_of(beat_head.data, params_q.append_page[3:0]);
    if (state_q == ST_APP_FRAME && addr_out_valid) app_frame_hi_q <= addr_out_frame_hi;
  end

  // HAZARD TABLE
  shr_walker_hazard u_hazard (
      .clk             (clk),
      .rst_n           (rst_n),
      .own_job         (job_q),
      .make_valid      (app_key_issue),
      .make_frame_hi   (app_frame_hi_q),
      .clear_valid     (hazard_clear_valid),
      .clear_job       (hazard_clear_job),
      .frame_hi        (hazard_frame_hi_q),
      .summary_frame_hi(addr_out_frame_hi),
      .summary_hit     (p1_sum_hazard),
      .append_frame_hi (app_frame_hi_q),
      .append_hit      (app_sum_hazard)
  );

  // APPEND MERGE AND SUMMARY WRITE
  shr_walker_merge u_merge (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_valid     (beat_valid && beat_is_merge),
      .beat_ready     (merge_beat_ready),
      .beat           (beat_head),
      .hazard_frame_hi(hazard_frame_hi_q),
      .clear_valid    (hazard_clear_valid),
      .clear_job      (hazard_clear_job),
      .wr_valid       (walker_axi_summary_wr_valid),
      .wr_ready       (axi_walker_summary_wr_ready),
      .wr             (walker_axi_summary_wr),
      .b_valid        (axi_walker_summary_b_valid),
      .b_resp         (axi_walker_summary_b_resp),
      .done_valid     (walker_fe_done_valid),
      .done           (walker_fe_done)
  );

  // PASS WINDOWS
  // Pass 1 runs from its first read to the selector's last page, pass 2 from its first read
  // to the job's last read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_fe_pass1 <= 1'b0;
      walker_fe_pass2 <= 1'b0;
    end else begin
      if (rd_take && walker_axi_rd_req.tag.cls inside {CLASS_BT_PASS1, CLASS_SUMMARY}) begin
        walker_fe_pass1 <= 1'b1;
      end else if ((scan_take && scan_head.last) ||
                   (rd_take && walker_axi_rd_req.tag.cls == CLASS_END_ATTEND)) begin
        walker_fe_pass1 <= 1'b0;
      end
      if (rd_take && walker_axi_rd_req.tag.cls inside {CLASS_BT_PASS2, CLASS_KEY, CLASS_VALUE} &&
          !(walker_axi_rd_req.tag.cls == CLASS_VALUE && walker_axi_rd_req.tag.last)) begin
        walker_fe_pass2 <= 1'b1;
      end else if (rd_take && (walker_axi_rd_req.tag.cls == CLASS_END_ATTEND ||
                               (walker_axi_rd_req.tag.cls == CLASS_VALUE &&
                                walker_axi_rd_req.tag.last))) begin
        walker_fe_pass2 <= 1'b0;
      end
    end
  end

endmodule
