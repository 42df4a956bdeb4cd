// Register map, ring types and register view shared by the engine and the quantizer.
package shr_ring_regs_pkg;

  // BUS SIZES
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned ADDR_W = 40;  // AXI address of both blocks
  localparam int unsigned JOB_W = 3;  // widest job tag of the blocks
  localparam int unsigned IN_FLIGHT_W = 4;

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
  localparam reg_offset_t REG_COUNTER_0 = 12'h060;
  localparam reg_offset_t REG_COUNTER_1 = 12'h064;
  localparam reg_offset_t REG_COUNTER_2 = 12'h068;
  localparam reg_offset_t REG_COUNTER_3 = 12'h06C;

  // FIXED VALUES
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

  // HALT STATES
  typedef enum logic [1:0] {
    HALT_RUN     = 2'd0,
    HALT_DRAIN   = 2'd1,
    HALT_STOPPED = 2'd2
  } halt_state_e;

  // COUNTERS
  localparam int unsigned COUNTERS = 4;
  localparam int unsigned COUNTER_W = 32;
  typedef logic [COUNTER_W-1:0] counter_t;

  // CAPTURED BUS ERROR
  typedef struct packed {
    logic valid;
    logic write;  // 1: write response, 0: read response
    logic [1:0] resp;
    logic [JOB_W-1:0] job;
    logic [3:0] source;
    logic [ADDR_W-1:0] addr;
  } err_view_t;

  // REGISTER VIEW
  typedef struct packed {
    logic ctrl_enable;
    logic busy;
    logic halted;
    logic asleep;
    logic [IN_FLIGHT_W-1:0] in_flight;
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
    err_view_t err;
    logic fatal_completion;
    ring_index_t fatal_index;
    counter_t [COUNTERS-1:0] counter;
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

endpackage
