// Types and constants that cross a unit boundary of the KV-page quantizer.
package shr_kvq_pkg;

  // BUS SIZES
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned ID_W = 7;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // BASIC TYPES
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [ID_W-1:0] id_t;
  typedef logic [1:0] resp_t;
  typedef logic [7:0] status_t;

  localparam resp_t RESP_OKAY = 2'b00;
  localparam resp_t RESP_SLVERR = 2'b10;
  localparam resp_t RESP_DECERR = 2'b11;

  // JOBS AND PAGES
  localparam int unsigned JOBS = 8;  // jobs in flight
  localparam int unsigned JOB_W = 3;
  localparam int unsigned PAGES_W = 16;  // page counts 1 to 65,535
  localparam int unsigned TOKENS = 16;  // tokens per page
  localparam int unsigned TOKENS_W = 5;  // valid token counts 1 to 16
  localparam int unsigned CHANNELS = 128;
  typedef logic [JOB_W-1:0] job_t;
  typedef logic [PAGES_W-1:0] page_t;
  typedef logic [TOKENS_W-1:0] tokens_t;

  // FRAME LAYOUTS
  localparam int unsigned SRC_FRAME_BYTES = 8704;
  localparam int unsigned SRC_V_OFFSET = 4096;
  localparam int unsigned SRC_LAST_BYTE = 8191;  // last byte read of a source frame
  localparam int unsigned DST_FRAME_BYTES = 4608;
  localparam int unsigned DST_V_OFFSET = 2048;
  localparam int unsigned DST_TRAILER_OFFSET = 4096;
  localparam int unsigned DST_LAST_BYTE = 4415;  // last byte written of a destination frame
  localparam int unsigned TABLE_ENTRIES_PER_BEAT = 16;

  // HALF-SLOT RING
  // A half is K or V of one page: eight 8-beat bursts, 64 words of 32 BF16 lanes.
  localparam int unsigned HALF_SLOTS = 8;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned HALF_BURSTS = 8;
  localparam int unsigned BURST_BEATS = 8;
  localparam int unsigned HALF_WORDS = 64;
  localparam int unsigned WORD_W = 6;
  localparam int unsigned LANES = 32;  // BF16 values in a read word
  localparam int unsigned BUFFER_READ_LATENCY = 2;  // drain read to data
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [WORD_W-1:0] word_t;

  // READ IDS
  // Page reads use slot * 8 + burst; descriptors and block tables have their own IDs.
  localparam id_t ID_DESCRIPTOR = 7'd64;
  localparam id_t ID_TABLE = 7'd65;
  localparam id_t ID_WRITE = 7'd0;  // every write

  // WRITE BURSTS OF A PAGE
  localparam int unsigned CODE_BURSTS = 4;  // per half
  localparam int unsigned CODE_HALF_BEATS = 32;  // 64 codes a beat
  localparam int unsigned TRAILER_BEATS = 5;
  localparam int unsigned PAGE_WRITE_BURSTS = 2 * CODE_BURSTS + 1;

  // FORMATS
  typedef enum logic [1:0] {
    FMT_E4M3 = 2'd0,
    FMT_E5M2 = 2'd1
  } format_e;

  // OPCODES
  localparam logic [3:0] OP_QUANTIZE = 4'd1;

  // READ CLASSES AND WRITE POINTS
  typedef enum logic [3:0] {
    RCLASS_DESCRIPTOR = 4'd0,
    RCLASS_SRC_TABLE  = 4'd1,
    RCLASS_DST_TABLE  = 4'd2,
    RCLASS_KEY        = 4'd3,
    RCLASS_VALUE      = 4'd4
  } rclass_e;

  typedef enum logic [3:0] {
    WPOINT_KEY        = 4'd1,
    WPOINT_VALUE      = 4'd2,
    WPOINT_TRAILER    = 4'd3,
    WPOINT_COMPLETION = 4'd4
  } wpoint_e;

  // STATUS CODES
  localparam status_t STATUS_OK = 8'h00;
  localparam status_t STATUS_BAD_OPCODE = 8'h01;
  localparam status_t STATUS_BAD_FORMAT = 8'h02;
  localparam status_t STATUS_BAD_PAGES = 8'h03;
  localparam status_t STATUS_BAD_TOKENS = 8'h04;
  localparam status_t STATUS_BAD_ALIGN = 8'h05;
  localparam status_t STATUS_BAD_ADDRESS = 8'h06;
  localparam status_t STATUS_ADDRESS_FAULT = 8'h08;
  localparam status_t STATUS_READ_SLVERR = 8'h10;
  localparam status_t STATUS_READ_DECERR = 8'h20;
  localparam status_t STATUS_WRITE_SLVERR = 8'h30;
  localparam status_t STATUS_WRITE_DECERR = 8'h40;

  function automatic status_t read_status(input rclass_e rclass, input resp_t resp);
    return (resp == RESP_DECERR ? STATUS_READ_DECERR : STATUS_READ_SLVERR) | status_t'(rclass);
  endfunction

  function automatic status_t write_status(input wpoint_e wpoint, input resp_t resp);
    return (resp == RESP_DECERR ? STATUS_WRITE_DECERR : STATUS_WRITE_SLVERR) | status_t'(wpoint);
  endfunction

  // DISPATCHED JOB
  // A job that failed validation is dispatched too, with its status, so that
  // its end marker keeps its place in ring order; it issues no reads.
  typedef struct packed {
    job_t job;
    status_t status;  // validation result
    format_e format;
    page_t pages;  // n, 1 to 65,535
    tokens_t last_tokens;  // valid tokens of page n - 1, 1 to 16
    addr_t src_table;
    addr_t dst_table;
    addr_t src_pool;
    addr_t dst_pool;
  } kvq_job_t;

  // DESCRIPTOR AND BLOCK-TABLE BEATS
  // Returned in order on their own IDs and routed by the page buffer.
  typedef struct packed {
    resp_t resp;
    data_t data;
  } kvq_beat_t;

  // HALF-SLOT RING ENTRY
  // Written by the reader when it allocates a slot, before the slot's first
  // read. An end marker closes a job, takes no slot and issues no read. It
  // stands in ring order after every half allocated before it, and when it
  // carries a nonzero status the job fails at that page with that status.
  typedef enum logic [1:0] {
    HALF_KEY   = 2'd0,
    HALF_VALUE = 2'd1,
    HALF_END   = 2'd2
  } half_kind_e;

  typedef struct packed {
    half_kind_e kind;
    job_t job;
    format_e format;
    page_t page;  // page index, or the failing page of an end marker
    logic last_page;  // page n - 1
    tokens_t tokens;  // valid tokens of this page
    addr_t src_addr;  // first byte of the half in the source frame
    addr_t dst_frame;  // first byte of the destination frame
    status_t status;  // end marker only
  } slot_entry_t;

  // COMPLETE HALF AT THE HEAD OF THE RING
  // max_magnitude is the largest finite normal |x| of the valid tokens as a
  // 15-bit BF16 magnitude, 0 when there is none.
  typedef struct packed {
    slot_t slot;
    slot_entry_t entry;
    logic [14:0] max_magnitude;
    logic error;  // a beat of the half answered SLVERR or DECERR
    status_t status;  // read status of the half when error is set
  } half_ready_t;

  // WRITE STREAM FROM THE QUANTIZER
  // One header a half or trailer, then its beats. A failed page sends no
  // header for what is not written; the job's end closes it.
  typedef enum logic [1:0] {
    WHDR_KEY     = 2'd0,
    WHDR_VALUE   = 2'd1,
    WHDR_TRAILER = 2'd2,
    WHDR_END     = 2'd3
  } write_kind_e;

  typedef struct packed {
    write_kind_e kind;
    job_t job;
    page_t page;  // page of a half or trailer; the failing page of an end
    logic last_page;
    addr_t dst_frame;
    logic nonfinite;  // trailer: the page had an infinity or NaN in a valid token
    status_t status;  // end: read status of the job, STATUS_OK when it read clean
  } write_header_t;

  // JOB RETIREMENT TO THE FRONT END
  typedef struct packed {
    job_t job;
    status_t status;
    page_t pages;  // leading pages written in full and answered OKAY
    logic nonfinite;
  } job_done_t;

  // COMPLETION RECORD WRITE
  // The job's tag is free once the record is issued, so what the record's
  // write response must still raise travels with the record through the writer
  // (comp_tag_t, returned with the response).
  typedef struct packed {
    job_t job;  // for the error capture of a failed record write
    logic irq;  // raise DONE on an OKAY response
    logic failed;  // raise ERROR on an OKAY response
  } comp_tag_t;

  typedef struct packed {
    comp_tag_t tag;
    addr_t addr;
    data_t data;
  } completion_t;

  // ERROR EVENT FOR THE CAPTURE REGISTERS
  typedef struct packed {
    logic write;
    resp_t resp;
    job_t job;
    logic [3:0] source;  // read class or write point
    addr_t addr;  // address of the failing burst
  } err_event_t;

  // UNIT CLOCK ENABLES
  typedef enum logic [1:0] {
    KVQ_UNIT_READER = 2'd0,
    KVQ_UNIT_BUFFER = 2'd1,
    KVQ_UNIT_QUANT  = 2'd2,
    KVQ_UNIT_WRITER = 2'd3
  } kvq_unit_e;
  localparam int unsigned KVQ_GATED_UNITS = 4;

endpackage
