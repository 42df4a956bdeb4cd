// ID value, descriptor fields and job-table types of the quantizer's front end.
package shr_kvq_frontend_pkg;
  import shr_kvq_pkg::*;

  // FIXED VALUES
  localparam logic [31:0] ID_VALUE = 32'h5348_4B51;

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
  localparam int unsigned DESC_BUFFER = 8;
  localparam int unsigned DESC_COUNT_W = 4;  // 0 to DESC_BUFFER
  localparam int unsigned HELD_W = 3;  // buffer entry pointer
  localparam int unsigned JOB_COUNT_W = 4;  // 0 to JOBS

  // Records issued and not yet answered: the writer's three with B
  // outstanding, its holding register and the record register.
  localparam int unsigned RECORD_COUNT_W = 3;

  // ALIGNMENT
  localparam int unsigned TABLE_ALIGN_W = 6;
  localparam int unsigned POOL_ALIGN_W = 9;

  // COUNTERS
  localparam int unsigned PERF_W = 32;
  typedef logic [PERF_W-1:0] perf_t;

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
  typedef shr_ring_regs_pkg::halt_state_e halt_state_e;
  localparam halt_state_e HALT_RUN = shr_ring_regs_pkg::HALT_RUN;
  localparam halt_state_e HALT_DRAIN = shr_ring_regs_pkg::HALT_DRAIN;
  localparam halt_state_e HALT_STOPPED = shr_ring_regs_pkg::HALT_STOPPED;

endpackage
