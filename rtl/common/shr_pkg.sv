// Types and constants shared by every unit of the attention engine.
package shr_pkg;

  // BUS SIZES
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 6;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned LEN_W = 3;  // bursts of 1 to 8 beats
  localparam int unsigned BURST_MAX = 8;

  // APB
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // JOB LIMITS
  localparam int unsigned JOBS = 4;  // jobs in flight
  localparam int unsigned JOB_W = 2;
  localparam int unsigned HEADS = 4;
  localparam int unsigned CHANNELS = 128;
  localparam int unsigned GROUPS = 4;  // 32-channel groups in a K, V or query row
  localparam int unsigned GROUP_CHANNELS = 32;
  localparam int unsigned TOKENS = 16;  // tokens per page
  localparam int unsigned MAX_PAGES = 8192;
  localparam int unsigned PAGE_W = 13;
  localparam int unsigned COUNT_W = 14;  // page counts 0 to 8192
  localparam int unsigned TOPK_MAX = 256;
  localparam int unsigned TOPK_W = 9;
  localparam int unsigned LENGTH_W = 18;  // tokens 1 to 131072
  localparam int unsigned FORCED_PAGES = 5;  // page 0 and the four most recent
  localparam int unsigned SUMMARY_BEATS = 8;
  localparam int unsigned PAGE_BEATS = 64;  // K or V beats of one page

  // FRAME LAYOUT
  localparam int unsigned FRAME_BYTES = 8704;
  localparam int unsigned V_OFFSET = 4096;
  localparam int unsigned SUMMARY_OFFSET = 8192;
  localparam int unsigned ROW_BYTES = 256;  // one token, or one head of query or output

  // REORDER BUFFER
  localparam int unsigned ROB_SLOTS = 64;
  localparam int unsigned SLOT_W = 6;

  // BASIC TYPES
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [LEN_W-1:0] len_t;  // beats minus one
  typedef logic [JOB_W-1:0] job_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [31:0] fp32_t;
  typedef logic [15:0] bf16_t;
  typedef logic [1:0] resp_t;

  localparam resp_t RESP_OKAY = 2'b00;
  localparam resp_t RESP_SLVERR = 2'b10;
  localparam resp_t RESP_DECERR = 2'b11;

  localparam fp32_t FP32_QNAN = 32'h7fc0_0000;
  localparam bf16_t BF16_QNAN = 16'h7fc0;

  // OPCODES
  typedef enum logic [3:0] {
    OP_ATTEND = 4'd1,
    OP_APPEND = 4'd2
  } opcode_e;

  // READ CLASSES
  // Every read slot carries one; the AXI engine routes delivered beats by it.
  typedef enum logic [3:0] {
    CLASS_DESC           = 4'd0,
    CLASS_BT_PASS1       = 4'd1,
    CLASS_BT_PASS2       = 4'd2,
    CLASS_BT_APPEND      = 4'd3,
    CLASS_QUERY          = 4'd4,
    CLASS_SUMMARY        = 4'd5,
    CLASS_KEY            = 4'd6,
    CLASS_VALUE          = 4'd7,
    CLASS_APPEND_KEY     = 4'd8,
    CLASS_APPEND_SUMMARY = 4'd9,
    CLASS_END_ATTEND     = 4'd10,
    CLASS_END_APPEND     = 4'd11
  } class_e;

  // WRITE CLIENTS
  typedef enum logic [1:0] {
    WCLIENT_OUTPUT     = 2'd0,
    WCLIENT_SUMMARY    = 2'd1,
    WCLIENT_PAGE_LIST  = 2'd2,
    WCLIENT_COMPLETION = 2'd3
  } wclient_e;
  localparam int unsigned WCLIENTS = 4;

  // STATUS CODES
  // Read errors are STATUS_READ_SLVERR or STATUS_READ_DECERR ORed with the class,
  // write errors STATUS_WRITE_SLVERR or STATUS_WRITE_DECERR ORed with the client plus one.
  typedef logic [7:0] status_t;
  localparam status_t STATUS_OK = 8'h00;
  localparam status_t STATUS_BAD_OPCODE = 8'h01;
  localparam status_t STATUS_BAD_HEADS = 8'h02;
  localparam status_t STATUS_BAD_TOPK = 8'h03;
  localparam status_t STATUS_BAD_LENGTH = 8'h04;
  localparam status_t STATUS_BAD_ALIGN = 8'h05;
  localparam status_t STATUS_BAD_ADDRESS = 8'h06;
  localparam status_t STATUS_ADDRESS_FAULT = 8'h08;
  localparam status_t STATUS_READ_SLVERR = 8'h10;
  localparam status_t STATUS_READ_DECERR = 8'h20;
  localparam status_t STATUS_WRITE_SLVERR = 8'h30;
  localparam status_t STATUS_WRITE_DECERR = 8'h40;

  function automatic status_t read_status(input class_e cls, input resp_t resp);
    return (resp == RESP_DECERR ? STATUS_READ_DECERR : STATUS_READ_SLVERR) | status_t'(cls);
  endfunction

  function automatic status_t write_status(input wclient_e client, input resp_t resp);
    return (resp == RESP_DECERR ? STATUS_WRITE_DECERR : STATUS_WRITE_SLVERR) |
        status_t'({6'd0, client} + 8'd1);
  endfunction

  // JOB TABLE ENTRY
  // Validated descriptor fields, held by the front end for every job in flight.
  typedef struct packed {
    opcode_e opcode;
    logic page_list;  // write the selected-page list
    logic [2:0] heads;  // 1 to 4
    logic [TOPK_W-1:0] topk;  // 1 to 256
    logic [LENGTH_W-1:0] length;  // tokens
    count_t pages;  // ceil(length / 16)
    logic [4:0] last_tokens;  // valid tokens of the last page, 1 to 16
    logic full_select;  // pages <= topk + 5, so pass 1 is skipped
    page_t append_page;
    logic [3:0] append_slot;
    addr_t block_table;
    addr_t pool;
    addr_t query;
    addr_t output_addr;
    addr_t page_list_addr;
  } job_params_t;

  // SLOT TAG
  // part: burst index within the page for K and V (two tokens a burst),
  // head for the query, beat offset / 4 for pass-1 block-table bursts.
  typedef struct packed {
    job_t job;
    class_e cls;
    page_t page;
    logic [2:0] part;
    logic [4:0] tokens;  // valid tokens of this page, 1 to 16
    logic last;  // last summary of pass 1, last V burst of the job
  } tag_t;

  // READ REQUEST
  // An end marker (CLASS_END_*) takes a slot but issues no burst; status is the walker's own.
  typedef struct packed {
    addr_t addr;
    len_t len;
    tag_t tag;
    status_t status;
  } rd_req_t;

  // DELIVERED BEAT
  // error marks a beat whose response was not OKAY; status then holds its code.
  // On an end marker, status is the job's final read status.
  typedef struct packed {
    tag_t tag;
    logic [2:0] beat;  // beat within its burst
    logic error;
    status_t status;
    data_t data;
  } stream_t;

  // WRITE BEAT
  // addr, len and job are held for every beat of a burst; last ends it.
  typedef struct packed {
    addr_t addr;
    len_t  len;
    job_t  job;
    logic  last;
    data_t data;
  } wr_beat_t;

  // ERROR CAPTURE
  typedef struct packed {
    logic valid;  // one-cycle event from the AXI engine
    logic write;  // 1: write response, 0: read response
    resp_t resp;
    job_t job;
    logic [3:0] source;  // read class, or write client
    addr_t addr;
  } err_capture_t;

  // PASS-1 SCORE
  // end_marker closes the job for the selector; no score rides with it.
  typedef struct packed {
    job_t job;
    page_t page;
    fp32_t score;
    logic last;  // last scored page of the job
    logic end_marker;
    status_t status;
  } score_t;

  // SCAN OUTPUT
  // none flags the closing item of an aborted selection.
  typedef struct packed {
    job_t job;
    page_t page;
    logic last;
    logic none;
  } scan_t;

  // LOGITS OF ONE TOKEN
  typedef struct packed {
    job_t job;
    page_t page;
    logic [3:0] token;
    logic masked;  // token past L
    logic last_token;  // token 15 of the page
    logic last_page;  // last page of the job
    logic end_marker;
    status_t status;
    fp32_t [HEADS-1:0] logit;
  } logit_t;

  // PROBABILITIES OF ONE PAGE
  // shift is m_new - m_old per head, saturated at 255.
  typedef struct packed {
    job_t job;
    page_t page;
    logic [HEADS-1:0][7:0] shift;
    fp32_t [TOKENS-1:0][HEADS-1:0] prob;
  } prob_page_t;

  // PV PRODUCTS OF ONE V BEAT
  // rescale asks for acc * 2^-shift before this beat's add, on a page's first token.
  typedef struct packed {
    job_t job;
    logic [1:0] group;
    logic skip;  // masked token, nothing is added
    logic rescale;
    logic [HEADS-1:0][7:0] shift;
    logic end_marker;
    status_t status;
    fp32_t [HEADS-1:0][GROUP_CHANNELS-1:0] products;
  } product_t;

  // RUNNING SUMS AT THE END OF A JOB
  typedef struct packed {
    job_t job;
    fp32_t [HEADS-1:0] totals;
  } sums_t;

  // JOB DONE REPORT
  typedef struct packed {
    job_t job;
    status_t status;
  } done_t;

  // UNIT CLOCK ENABLES
  typedef enum logic [2:0] {
    UNIT_WALKER    = 3'd0,
    UNIT_AXI       = 3'd1,
    UNIT_MUL_ARRAY = 3'd2,
    UNIT_TOPK      = 3'd3,
    UNIT_SOFTMAX   = 3'd4,
    UNIT_OUTPUT    = 3'd5
  } unit_e;
  localparam int unsigned GATED_UNITS = 6;

endpackage
