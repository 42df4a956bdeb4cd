// Register offsets and fields of the quantizer.

localparam logic [11:0] KVQ_REG_ID = 12'h000;
localparam logic [11:0] KVQ_REG_VERSION = 12'h004;
localparam logic [11:0] KVQ_REG_CTRL = 12'h008;
localparam logic [11:0] KVQ_REG_STATUS = 12'h00c;
localparam logic [11:0] KVQ_REG_DESC_BASE_LO = 12'h010;
localparam logic [11:0] KVQ_REG_DESC_BASE_HI = 12'h014;
localparam logic [11:0] KVQ_REG_DESC_SIZE = 12'h018;
localparam logic [11:0] KVQ_REG_DESC_HEAD = 12'h01c;
localparam logic [11:0] KVQ_REG_DESC_TAIL = 12'h020;
localparam logic [11:0] KVQ_REG_COMP_BASE_LO = 12'h024;
localparam logic [11:0] KVQ_REG_COMP_BASE_HI = 12'h028;
localparam logic [11:0] KVQ_REG_COMP_SIZE = 12'h02c;
localparam logic [11:0] KVQ_REG_COMP_HEAD = 12'h030;
localparam logic [11:0] KVQ_REG_COMP_TAIL = 12'h034;
localparam logic [11:0] KVQ_REG_IRQ_STATUS = 12'h040;
localparam logic [11:0] KVQ_REG_IRQ_ENABLE = 12'h044;
localparam logic [11:0] KVQ_REG_ERR_ADDR_LO = 12'h050;
localparam logic [11:0] KVQ_REG_ERR_ADDR_HI = 12'h054;
localparam logic [11:0] KVQ_REG_ERR_INFO = 12'h058;
localparam logic [11:0] KVQ_REG_FATAL_INFO = 12'h05c;
localparam logic [11:0] KVQ_REG_PERF_PAGES = 12'h060;
localparam logic [11:0] KVQ_REG_PERF_READ_BEATS = 12'h064;
localparam logic [11:0] KVQ_REG_PERF_WRITE_BEATS = 12'h068;
localparam logic [11:0] KVQ_REG_PERF_JOBS = 12'h06c;

localparam logic [31:0] KVQ_ID_VALUE = 32'h5348_4b51;
localparam logic [31:0] KVQ_VERSION_VALUE = 32'h0001_0000;

// STATUS fields
localparam logic [31:0] KVQ_STATUS_BUSY = 32'h1;
localparam logic [31:0] KVQ_STATUS_HALTED = 32'h2;
localparam logic [31:0] KVQ_STATUS_ASLEEP = 32'h4;

// IRQ causes
localparam logic [2:0] KVQ_IRQ_DONE = 3'b001;
localparam logic [2:0] KVQ_IRQ_ERROR = 3'b010;
localparam logic [2:0] KVQ_IRQ_FATAL = 3'b100;
