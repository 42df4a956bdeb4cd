// Quantize job descriptor and its 64-byte layout.
class shr_kvq_desc;

  logic [3:0] opcode;
  bit irq;
  logic [1:0] format;
  logic [31:0] cookie;
  logic [15:0] pages;
  logic [4:0] last_tokens;
  longint unsigned src_table;
  longint unsigned dst_table;
  longint unsigned src_pool;
  longint unsigned dst_pool;
  shr_kvq_line_t reserved_fill;  // set in bits the layout leaves unused

  function new();
    opcode = 4'd1;
    irq = 1'b0;
    format = 2'd0;
    cookie = '0;
    pages = 16'd1;
    last_tokens = 5'd16;
    src_table = 0;
    dst_table = 0;
    src_pool = 0;
    dst_pool = 0;
    reserved_fill = '0;
  endfunction

  static function shr_kvq_line_t used_bits();
    shr_kvq_line_t used;
    used = '0;
    used[3:0] = '1;
    used[9] = 1'b1;
    used[17:16] = '1;
    used[32+:32] = '1;
    used[64+:16] = '1;
    used[64+16+:5] = '1;
    used[128+:40] = '1;
    used[192+:40] = '1;
    used[256+:40] = '1;
    used[320+:40] = '1;
    return used;
  endfunction

  function shr_kvq_line_t pack();
    shr_kvq_line_t line;
    line = reserved_fill & ~used_bits();
    line[3:0] = opcode;
    line[9] = irq;
    line[17:16] = format;
    line[32+:32] = cookie;
    line[64+:16] = pages;
    line[64+16+:5] = last_tokens;
    line[128+:40] = src_table[39:0];
    line[192+:40] = dst_table[39:0];
    line[256+:40] = src_pool[39:0];
    line[320+:40] = dst_pool[39:0];
    return line;
  endfunction

  function void unpack(shr_kvq_line_t line);
    opcode = line[3:0];
    irq = line[9];
    format = line[17:16];
    cookie = line[32+:32];
    pages = line[64+:16];
    last_tokens = line[64+16+:5];
    src_table = 64'(line[128+:40]);
    dst_table = 64'(line[192+:40]);
    src_pool = 64'(line[256+:40]);
    dst_pool = 64'(line[320+:40]);
    reserved_fill = line & ~used_bits();
  endfunction

  function shr_kvq_desc copy();
    shr_kvq_desc other;
    other = new();
    other.unpack(pack());
    return other;
  endfunction

endclass
