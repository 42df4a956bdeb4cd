// Register map and descriptor types of the front end.
package shr_frontend_pkg;
  import shr_pkg::*;

  // REGISTER OFFSETS
  typedef logic [APB_ADDR_W-1:0] reg_offset_t;
  localparam reg_offset_t REG_ID = 12'h000;
  localparam reg_offset_t REG_VERSION = 12'h004;
  localparam reg_offset_t REG_CTRL = 12'h008;
  localparam reg_offset_t REG_STATUS = 12'h00C;
  localparam reg_offset_t REG_DESC_BASE_LO = 12'h010;
  localparam reg_offset_t REG_DESC_BASE_HI = 12'h014;
  localparam reg_offset_t REG_DESC_SIZE = 12'h018;
  localparam reg_offset_t REG_DESC_HEAD = 12'h01C;
  localparam reg_offset_t REG_DESC_TAIL = 12'h020;
  localparam reg_offset_t REG_COMP_BASE_LO = 12'h024;
  localparam reg_offset_t REG_COMP_BASE_HI = 12'h028;
  localparam reg_offset_t REG_COMP_SIZE = 12'h02C;
  localparam reg_offset_t REG_COMP_HEAD = 12'h030;
  localparam reg_offset_t REG_COMP_TAIL = 12'h034;
  localparam reg_offset_t REG_IRQ_STATUS = 12'h040;
  localparam reg_offset_t REG_IRQ_ENABLE = 12'h044;
  localparam reg_offset_t REG_ERR_ADDR_LO = 12'h050;
  localparam reg_offset_t REG_ERR_ADDR_HI = 12'h054;
  localparam reg_offset_t REG_ERR_INFO = 12'h058;
  localparam reg_offset_t REG_FATAL_INFO = 12'h05C;
  localparam reg_offset_t REG_PERF_PASS1 = 12'h060;
  localparam reg_offset_t REG_PERF_PASS2 = 12'h064;
  localparam reg_offset_t REG_PERF_READ_BEATS = 12'h068;
  localparam reg_offset_t REG_PERF_JOBS = 12'h06C;

  // FIXED VALUES
  localparam logic [31:0] ID_VALUE = 32'h5348_5241;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // IRQ CAUSES
  localparam int unsigned IRQ_CAUSES = 3;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_FATAL = 2;

  // RINGS
  localparam int unsigned RING_W = 16;
  typedef logic [RING_W-1:0] ring_index_t;
  localparam int unsigned RING_BASE_LSB = 6;  // 64-byte entries
  localparam int unsigned RING_MIN_ENTRIES = 2;
  typedef logic [ADDR_W-1:RING_BASE_LSB] ring_base_t;

  // Descriptors buffered past the job table, counting reads under way.
  localparam int unsigned DESC_BUFFER = 2;

  // ALIGNMENT
  localparam int unsigned BLOCK_TABLE_ALIGN_W = 8;
  localparam int unsigned POOL_ALIGN_W = 9;
  localparam int unsigned ROW_ALIGN_W = 8;
  localparam int unsigned PAGE_LIST_ALIGN_W = 6;

  // LIMITS
  localparam int unsigned MAX_LENGTH = 131072;
  localparam int unsigned PAGE_LIST_PER_BEAT_W = 5;  // 32 entries a beat
  localparam int unsigned LIST_BEATS_W = 9;  // up to 256 beats

  // REGISTER VIEW
  typedef struct packed {
    logic ctrl_enable;
    logic busy;
    logic halted;
    logic asleep;
    logic [2:0] in_flight;
    ring_base_t desc_base;
    ring_index_t desc_size;
    ring_index_t desc_head;
    ring_index_t desc_tail;
    ring_base_t comp_base;
    ring_index_t comp_size;
    ring_index_t comp_head;
    ring_index_t comp_tail;
    logic [IRQ_CAUSES-1:0] irq_status;
    logic [IRQ_CAUSES-1:0] irq_enable;
    err_capture_t err;
    logic fatal_completion;
    ring_index_t fatal_index;
    logic [31:0] perf_pass1;
    logic [31:0] perf_pass2;
    logic [31:0] perf_read_beats;
    logic [31:0] perf_jobs;
  } reg_view_t;

  // REGISTER WRITE STROBES
  typedef struct packed {
    logic ctrl;
    logic desc_base_lo;
    logic desc_base_hi;
    logic desc_size;
    logic desc_tail;
    logic comp_base_lo;
    logic comp_base_hi;
    logic comp_size;
    logic comp_head;
    logic irq_status;
    logic irq_enable;
    logic err_info;
  } reg_write_t;

  // DESCRIPTOR FIELDS
  typedef struct packed {
    logic [3:0] opcode;
    logic page_list;
    logic irq;
    logic [31:0] cookie;
    logic [2:0] heads;
    logic [TOPK_W-1:0] topk;
    logic [LENGTH_W-1:0] length;
    addr_t block_table;
    addr_t pool;
    addr_t query;
    addr_t output_addr;
    addr_t page_list_addr;
    page_t append_page;
    logic [3:0] append_slot;
  } desc_fields_t;

  // CHECKED DESCRIPTOR
  typedef struct packed {
    desc_fields_t fields;
    ring_index_t index;
    count_t pages;
    logic [4:0] last_tokens;
    logic full_select;
    count_t selected;  // min(pages, topk + 5)
    status_t status;
  } desc_checked_t;

  // JOB TABLE ENTRY FOR THE RECORD
  typedef struct packed {
    logic [3:0] opcode;
    logic irq;
    logic [31:0] cookie;
    ring_index_t index;
    count_t selected;
  } job_record_t;

  // HALT STATES
  typedef enum logic [1:0] {
    HALT_RUN     = 2'd0,
    HALT_DRAIN   = 2'd1,
    HALT_STOPPED = 2'd2
  } halt_state_e;

endpackage
