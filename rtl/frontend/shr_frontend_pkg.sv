// ID value and descriptor types of the front end.
package shr_frontend_pkg;
  import shr_pkg::*;

  // FIXED VALUES
  localparam logic [31:0] ID_VALUE = 32'h5348_5241;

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
  typedef shr_ring_regs_pkg::halt_state_e halt_state_e;
  localparam halt_state_e HALT_RUN = shr_ring_regs_pkg::HALT_RUN;
  localparam halt_state_e HALT_STOPPED = shr_ring_regs_pkg::HALT_STOPPED;

endpackage
