// Job descriptor fields and their 64-byte layout.
class shr_descriptor;

  logic [3:0] opcode;
  bit page_list;
  bit irq;
  logic [31:0] cookie;
  logic [2:0] heads;
  logic [8:0] topk;
  logic [17:0] length;
  longint unsigned block_table;
  longint unsigned pool;
  longint unsigned query;
  longint unsigned output_addr;
  longint unsigned page_list_addr;
  logic [12:0] append_page;
  logic [3:0] append_slot;
  shr_line_t reserved_fill;  // set in bits the layout leaves unused

  function new();
    opcode = 4'd1;
    heads = 3'd1;
    topk = 9'd1;
    length = 18'd16;
    reserved_fill = '0;
  endfunction

  function shr_line_t pack();
    shr_line_t line;
    line = reserved_fill;
    line[3:0] = opcode;
    line[8] = page_list;
    line[9] = irq;
    line[32+:32] = cookie;
    line[64+:3] = heads;
    line[64+16+:9] = topk;
    line[96+:18] = length;
    line[128+:40] = block_table[39:0];
    line[192+:40] = pool[39:0];
    line[256+:40] = query[39:0];
    line[320+:40] = output_addr[39:0];
    line[384+:40] = page_list_addr[39:0];
    line[448+:13] = append_page;
    line[448+16+:4] = append_slot;
    return line;
  endfunction

  function void unpack(shr_line_t line);
    opcode = line[3:0];
    page_list = line[8];
    irq = line[9];
    cookie = line[32+:32];
    heads = line[64+:3];
    topk = line[64+16+:9];
    length = line[96+:18];
    block_table = 64'(line[128+:40]);
    pool = 64'(line[192+:40]);
    query = 64'(line[256+:40]);
    output_addr = 64'(line[320+:40]);
    page_list_addr = 64'(line[384+:40]);
    append_page = line[448+:13];
    append_slot = line[448+16+:4];
  endfunction

  // Fills every bit the layout does not use, to show they are ignored.
  function void fill_reserved(longint unsigned seed);
    shr_line_t used;
    used = '0;
    used[3:0] = '1;
    used[9:8] = '1;
    used[32+:32] = '1;
    used[64+:3] = '1;
    used[64+16+:9] = '1;
    used[96+:18] = '1;
    used[128+:40] = '1;
    used[192+:40] = '1;
    used[256+:40] = '1;
    used[320+:40] = '1;
    used[384+:40] = '1;
    used[448+:13] = '1;
    used[448+16+:4] = '1;
    for (int word = 0; word < 8; word++) begin
      reserved_fill[64*word+:64] = shr_memory_image::mix(seed + word);
    end
    reserved_fill = reserved_fill & ~used;
  endfunction

endclass
