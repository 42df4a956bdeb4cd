// Reference model of the top-p sampler: descriptors, records, rows and job results.
package shr_topp_model_pkg;

  typedef struct packed {
    logic [3:0]  opcode;
    logic        irq;
    logic [31:0] cookie;
    logic [39:0] row;
    logic [18:0] length;
    logic [31:0] scale;
    logic [16:0] top_p;
    logic [31:0] draw;
  } topp_desc_t;  // descriptor fields as written in memory, before validation

  typedef struct packed {
    logic [31:0] cookie;
    logic [7:0]  status;
    logic [3:0]  opcode;
    logic [2:0]  pass;
    logic        skipped;
    logic [15:0] desc_index;
    logic [17:0] token;
    logic [17:0] argmax;
    logic [31:0] max;
    logic [18:0] nucleus;
  } topp_record_t;  // completion record fields

  // OPCODES AND RESPONSES
  localparam logic [3:0] TOPP_OP_SAMPLE = 4'd1;
  localparam logic [3:0] TOPP_OP_GREEDY = 4'd2;
  localparam logic [1:0] TOPP_RESP_OKAY = 2'b00;
  localparam logic [1:0] TOPP_RESP_SLVERR = 2'b10;
  localparam logic [1:0] TOPP_RESP_DECERR = 2'b11;

  // STATUS CODES
  localparam logic [7:0] TOPP_STATUS_OK = 8'h00;
  localparam logic [7:0] TOPP_STATUS_BAD_OPCODE = 8'h01;
  localparam logic [7:0] TOPP_STATUS_BAD_LENGTH = 8'h02;
  localparam logic [7:0] TOPP_STATUS_BAD_SCALE = 8'h03;
  localparam logic [7:0] TOPP_STATUS_BAD_TOP_P = 8'h04;
  localparam logic [7:0] TOPP_STATUS_BAD_ALIGN = 8'h05;
  localparam logic [7:0] TOPP_STATUS_BAD_ADDRESS = 8'h06;
  localparam logic [7:0] TOPP_STATUS_NONFINITE = 8'h09;
  localparam logic [7:0] TOPP_STATUS_NO_FINITE = 8'h0A;
  localparam logic [7:0] TOPP_STATUS_CHANGED = 8'h0B;
  localparam logic [7:0] TOPP_STATUS_READ_SLVERR = 8'h11;
  localparam logic [7:0] TOPP_STATUS_READ_DECERR = 8'h21;

  // LIMITS
  localparam int unsigned TOPP_LANES = 16;
  localparam int unsigned TOPP_LENGTH_MAX = 262144;
  localparam int unsigned TOPP_TOP_P_ONE = 65536;
  localparam longint unsigned TOPP_ADDR_LIMIT = 64'd1 << 40;

  // DESCRIPTOR BEAT
  function automatic logic [511:0] topp_desc_encode(topp_desc_t desc);
    logic [511:0] beat;
    beat = '0;
    beat[3:0] = desc.opcode;
    beat[9] = desc.irq;
    beat[32+:32] = desc.cookie;
    beat[64+:32] = desc.row[31:0];
    beat[96+:8] = desc.row[39:32];
    beat[128+:19] = desc.length;
    beat[160+:32] = desc.scale;
    beat[192+:17] = desc.top_p;
    beat[224+:32] = desc.draw;
    return beat;
  endfunction

  function automatic topp_desc_t topp_desc_decode(logic [511:0] beat);
    topp_desc_t desc;
    desc.opcode = beat[3:0];
    desc.irq = beat[9];
    desc.cookie = beat[32+:32];
    desc.row = {beat[96+:8], beat[64+:32]};
    desc.length = beat[128+:19];
    desc.scale = beat[160+:32];
    desc.top_p = beat[192+:17];
    desc.draw = beat[224+:32];
    return desc;
  endfunction

  // Bits of the descriptor beat that carry a field; every other bit is reserved.
  function automatic logic [511:0] topp_desc_used_bits();
    logic [511:0] used;
    used = '0;
    used[3:0] = '1;
    used[9] = 1'b1;
    used[32+:32] = '1;
    used[64+:40] = '1;
    used[128+:19] = '1;
    used[160+:32] = '1;
    used[192+:17] = '1;
    used[224+:32] = '1;
    return used;
  endfunction

  // COMPLETION RECORD BEAT
  function automatic logic [511:0] topp_record_encode(topp_record_t record);
    logic [511:0] beat;
    beat = '0;
    beat[31:0] = record.cookie;
    beat[39:32] = record.status;
    beat[43:40] = record.opcode;
    beat[46:44] = record.pass;
    beat[47] = record.skipped;
    beat[63:48] = record.desc_index;
    beat[64+:18] = record.token;
    beat[96+:18] = record.argmax;
    beat[128+:32] = record.max;
    beat[160+:19] = record.nucleus;
    return beat;
  endfunction

  function automatic topp_record_t topp_record_decode(logic [511:0] beat);
    topp_record_t record;
    record.cookie = beat[31:0];
    record.status = beat[39:32];
    record.opcode = beat[43:40];
    record.pass = beat[46:44];
    record.skipped = beat[47];
    record.desc_index = beat[63:48];
    record.token = beat[64+:18];
    record.argmax = beat[96+:18];
    record.max = beat[128+:32];
    record.nucleus = beat[160+:19];
    return record;
  endfunction

  function automatic logic [7:0] topp_read_status(logic [1:0] resp);
    return resp == TOPP_RESP_DECERR ? TOPP_STATUS_READ_DECERR : TOPP_STATUS_READ_SLVERR;
  endfunction

  `include "shr_ref_fp.svh"
  `include "shr_topp_row.svh"
  `include "shr_topp_model.svh"

endpackage
