// Register offsets, fields, status codes and FP32 constants of the sampler.

localparam logic [11:0] TOPP_REG_ID = 12'h000;
localparam logic [11:0] TOPP_REG_VERSION = 12'h004;
localparam logic [11:0] TOPP_REG_CTRL = 12'h008;
localparam logic [11:0] TOPP_REG_STATUS = 12'h00c;
localparam logic [11:0] TOPP_REG_DESC_BASE_LO = 12'h010;
localparam logic [11:0] TOPP_REG_DESC_BASE_HI = 12'h014;
localparam logic [11:0] TOPP_REG_DESC_SIZE = 12'h018;
localparam logic [11:0] TOPP_REG_DESC_HEAD = 12'h01c;
localparam logic [11:0] TOPP_REG_DESC_TAIL = 12'h020;
localparam logic [11:0] TOPP_REG_COMP_BASE_LO = 12'h024;
localparam logic [11:0] TOPP_REG_COMP_BASE_HI = 12'h028;
localparam logic [11:0] TOPP_REG_COMP_SIZE = 12'h02c;
localparam logic [11:0] TOPP_REG_COMP_HEAD = 12'h030;
localparam logic [11:0] TOPP_REG_COMP_TAIL = 12'h034;
localparam logic [11:0] TOPP_REG_IRQ_STATUS = 12'h040;
localparam logic [11:0] TOPP_REG_IRQ_ENABLE = 12'h044;
localparam logic [11:0] TOPP_REG_ERR_ADDR_LO = 12'h050;
localparam logic [11:0] TOPP_REG_ERR_ADDR_HI = 12'h054;
localparam logic [11:0] TOPP_REG_ERR_INFO = 12'h058;
localparam logic [11:0] TOPP_REG_FATAL_INFO = 12'h05c;
localparam logic [11:0] TOPP_REG_PERF_PASSES = 12'h060;
localparam logic [11:0] TOPP_REG_PERF_READ_BEATS = 12'h064;
localparam logic [11:0] TOPP_REG_PERF_WRITE_BEATS = 12'h068;
localparam logic [11:0] TOPP_REG_PERF_JOBS = 12'h06c;

localparam logic [31:0] TOPP_ID_VALUE = 32'h5348_5450;
localparam logic [31:0] TOPP_VERSION_VALUE = 32'h0000_0009;

// STATUS fields
localparam logic [31:0] TOPP_STATUS_BUSY = 32'h1;
localparam logic [31:0] TOPP_STATUS_HALTED = 32'h2;
localparam logic [31:0] TOPP_STATUS_ASLEEP = 32'h4;

// IRQ causes
localparam logic [2:0] TOPP_IRQ_DONE = 3'b001;
localparam logic [2:0] TOPP_IRQ_ERROR = 3'b010;
localparam logic [2:0] TOPP_IRQ_FATAL = 3'b100;

// ERR_INFO sources
localparam int TOPP_SOURCE_DESCRIPTOR = 0;
localparam int TOPP_SOURCE_LOGITS = 1;
localparam int TOPP_SOURCE_COMPLETION = 4;

// Read IDs
localparam int TOPP_ID_LOGITS = 0;
localparam int TOPP_ID_DESCRIPTOR = 1;
localparam int TOPP_LOGITS_OUTSTANDING = 64;
localparam int TOPP_DESCRIPTORS_OUTSTANDING = 4;
localparam int TOPP_JOBS = 4;

// Opcodes and status codes
localparam logic [3:0] TOPP_OP_SAMPLE = 4'd1;
localparam logic [3:0] TOPP_OP_GREEDY = 4'd2;
localparam logic [7:0] TOPP_OK = 8'h00;
localparam logic [7:0] TOPP_BAD_OPCODE = 8'h01;
localparam logic [7:0] TOPP_BAD_LENGTH = 8'h02;
localparam logic [7:0] TOPP_BAD_SCALE = 8'h03;
localparam logic [7:0] TOPP_BAD_TOP_P = 8'h04;
localparam logic [7:0] TOPP_BAD_ALIGN = 8'h05;
localparam logic [7:0] TOPP_BAD_ADDRESS = 8'h06;
localparam logic [7:0] TOPP_NONFINITE = 8'h09;
localparam logic [7:0] TOPP_NO_FINITE = 8'h0a;
localparam logic [7:0] TOPP_CHANGED = 8'h0b;
localparam logic [7:0] TOPP_READ_SLVERR = 8'h11;
localparam logic [7:0] TOPP_READ_DECERR = 8'h21;

// Row limits
localparam int TOPP_V_MAX = 262144;
localparam longint unsigned TOPP_ADDR_LIMIT = 64'd1 << 40;

// FP32 values
localparam logic [31:0] FP32_LOG2E = 32'h3fb8_aa3b;  // log2(e), T = 1.0
localparam logic [31:0] FP32_NEG_INF = 32'hff80_0000;
localparam logic [31:0] FP32_POS_INF = 32'h7f80_0000;
localparam logic [31:0] FP32_NAN = 32'h7fc0_0000;
localparam logic [31:0] FP32_SMALLEST_NORMAL = 32'h0080_0000;
localparam logic [31:0] FP32_LARGEST = 32'h7f7f_ffff;
localparam logic [31:0] FP32_DRAW_MAX = 32'hffff_ffff;
