// ID and version values, descriptor fields and job-table types of the sampler's front end.
package shr_topp_frontend_pkg;
  import shr_topp_pkg::*;

  // FIXED VALUES
  localparam logic [31:0] ID_VALUE = 32'h5348_5450;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0009;

  // SHARED REGISTER MAP
  // Names that the front end and its checks take from the common register map.
  localparam int unsigned CTRL_ENABLE = shr_ring_regs_pkg::CTRL_ENABLE;
  localparam int unsigned CTRL_CLEAR_COUNTERS = shr_ring_regs_pkg::CTRL_CLEAR_COUNTERS;
  localparam int unsigned IRQ_CAUSES = shr_ring_regs_pkg::IRQ_CAUSES;
  localparam int unsigned IRQ_DONE = shr_ring_regs_pkg::IRQ_DONE;
  localparam int unsigned IRQ_ERROR = shr_ring_regs_pkg::IRQ_ERROR;
  localparam int unsigned IRQ_FATAL = shr_ring_regs_pkg::IRQ_FATAL;
  localparam int unsigned RING_W = shr_ring_regs_pkg::RING_W;
  localparam int unsigned RING_BASE_LSB = shr_ring_regs_pkg::RING_BASE_LSB;
  typedef shr_ring_regs_pkg::ring_index_t ring_index_t;
  typedef shr_ring_regs_pkg::ring_base_t ring_base_t;

  // Descriptors past the job table, counting reads under way.
  localparam int unsigned DESC_BUFFER = 4;
  localparam int unsigned DESC_COUNT_W = 3;  // 0 to DESC_BUFFER
  localparam int unsigned HELD_W = 2;  // buffer entry pointer
  localparam int unsigned JOB_COUNT_W = 3;  // 0 to JOBS

  // Records issued and not yet answered, held in the write tracker.
  localparam int unsigned RECORDS_OPEN = 4;
  localparam int unsigned RECORD_COUNT_W = 3;  // 0 to RECORDS_OPEN

  // ERROR SOURCES
  localparam logic [3:0] SOURCE_DESCRIPTOR = 4'd0;
  localparam logic [3:0] SOURCE_LOGITS = 4'd1;
  localparam logic [3:0] SOURCE_COMPLETION = 4'd4;

  // COUNTERS
  localparam int unsigned PERF_W = 32;
  typedef logic [PERF_W-1:0] perf_t;

  // DESCRIPTOR FIELDS
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned DESC_IRQ_BIT = 9;  // in word 0
  localparam int unsigned ROW_ALIGN_W = 6;
  localparam int unsigned FP32_EXP_LSB = 23;
  localparam int unsigned FP32_EXP_W = 8;
  localparam logic [P_W-1:0] TOP_P_ONE = P_W'(65536);

  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic irq;
    logic [31:0] cookie;
    addr_t row;
    length_t length;
    fp32_t scale;
    top_p_t top_p;
    logic [31:0] draw;
  } desc_fields_t;

  // CHECKED DESCRIPTOR
  typedef struct packed {
    desc_fields_t fields;
    ring_index_t index;
    status_t status;
  } desc_checked_t;

  // JOB TABLE ENTRY FOR THE RECORD
  typedef struct packed {
    logic [OPCODE_W-1:0] opcode;
    logic irq;
    logic [31:0] cookie;
    ring_index_t index;
  } job_record_t;

  // RECORD TRACKING
  // Travels with an issued record until its B response, because the tag can
  // be given to a new job in the meantime.
  typedef struct packed {
    job_t  job;
    logic  irq;
    logic  failed;
    addr_t addr;
  } record_tag_t;

  // CAPTURED ERROR
  typedef struct packed {
    logic write;
    resp_t resp;
    job_t job;
    logic [3:0] source;
    addr_t addr;
  } err_info_t;

  // HALT STATES
  typedef shr_ring_regs_pkg::halt_state_e halt_state_e;
  localparam halt_state_e HALT_RUN = shr_ring_regs_pkg::HALT_RUN;
  localparam halt_state_e HALT_DRAIN = shr_ring_regs_pkg::HALT_DRAIN;
  localparam halt_state_e HALT_STOPPED = shr_ring_regs_pkg::HALT_STOPPED;

endpackage
