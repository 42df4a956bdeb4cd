// Register map, descriptor fields and job-table types of the quantizer's front end.
package shr_kvq_frontend_pkg;
  import shr_kvq_pkg::*;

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
  localparam reg_offset_t REG_PERF_PAGES = 12'h060;
  localparam reg_offset_t REG_PERF_READ_BEATS = 12'h064;
  localparam reg_offset_t REG_PERF_WRITE_BEATS = 12'h068;
  localparam reg_offset_t REG_PERF_JOBS = 12'h06C;

  // FIXED VALUES
  localparam logic [31:0] ID_VALUE = 32'h5348_4B51;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  // CTRL BITS
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 1;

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

  // Descriptors past the job table, counting reads under way.
  localparam int unsigned DESC_BUFFER = 2;
  localparam int unsigned DESC_COUNT_W = 2;
  localparam int unsigned JOB_COUNT_W = 3;  // 0 to JOBS

  // ALIGNMENT
  localparam int unsigned TABLE_ALIGN_W = 6;
  localparam int unsigned POOL_ALIGN_W = 9;

  // COUNTERS
  localparam int unsigned PERF_W = 32;
  typedef logic [PERF_W-1:0] perf_t;

  // REGISTER VIEW
  typedef struct packed {
    logic ctrl_enable;
    logic busy;
    logic halted;
    logic asleep;
    logic [JOB_COUNT_W-1:0] in_flight;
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
    logic err_valid;
    err_event_t err;
    logic fatal_completion;
    ring_index_t fatal_index;
    perf_t perf_pages;
    perf_t perf_read_beats;
    perf_t perf_write_beats;
    perf_t perf_jobs;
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
    logic irq;
    logic [1:0] format;
    logic [31:0] cookie;
    page_t pages;
    tokens_t last_tokens;
    addr_t src_table;
    addr_t dst_table;
    addr_t src_pool;
    addr_t dst_pool;
  } desc_fields_t;

  // CHECKED DESCRIPTOR
  typedef struct packed {
    desc_fields_t fields;
    ring_index_t index;
    status_t status;
  } desc_checked_t;

  // JOB TABLE ENTRY FOR THE RECORD
  typedef struct packed {
    logic [3:0] opcode;
    logic irq;
    logic [31:0] cookie;
    ring_index_t index;
  } job_record_t;

  // JOB RESULT FOR THE RECORD
  typedef struct packed {
    status_t status;
    page_t pages;
    logic nonfinite;
  } job_result_t;

  // HALT STATES
  typedef enum logic [1:0] {
    HALT_RUN     = 2'd0,
    HALT_DRAIN   = 2'd1,
    HALT_STOPPED = 2'd2
  } halt_state_e;

endpackage
