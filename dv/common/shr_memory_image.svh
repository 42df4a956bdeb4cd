// Sparse 64-byte-line memory with hashed K and V fill and error ranges.
typedef logic [511:0] shr_line_t;

typedef struct {
  longint unsigned base;
  longint unsigned limit;  // first address past the range
  logic [1:0] resp;
} shr_error_range_t;

class shr_memory_image;

  shr_line_t lines[longint unsigned];
  shr_memory_image parent;  // lines not held here are read from the parent
  longint unsigned hash_seed;
  int hash_exponent_low;  // hashed values have biased exponents low to low + 3
  shr_error_range_t read_errors[$];
  shr_error_range_t write_errors[$];

  function new(longint unsigned seed = 1, shr_memory_image parent = null);
    this.hash_seed = seed;
    this.parent = parent;
    this.hash_exponent_low = 124;
  endfunction

  static function longint unsigned mix(longint unsigned x);
    x = x + 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    return x ^ (x >> 31);
  endfunction

  // HASHED FILL
  // Every unwritten line reads as BF16 values with random sign and mantissa.
  function shr_line_t hash_line(longint unsigned addr);
    shr_line_t line;
    longint unsigned value;
    logic [15:0] element;
    if (parent != null) return parent.hash_line(addr);
    for (int word = 0; word < 8; word++) begin
      value = mix(hash_seed ^ (((addr >> 6) << 3) + word));
      for (int part = 0; part < 4; part++) begin
        element[15] = value[16*part+15];
        element[14:7] = 8'(hash_exponent_low + int'(value[16*part+8+:2]));
        element[6:0] = value[16*part+:7];
        line[(word*4+part)*16+:16] = element;
      end
    end
    return line;
  endfunction

  // LINES
  function bit holds(longint unsigned addr);
    if (lines.exists(addr >> 6)) return 1;
    if (parent != null) return parent.holds(addr);
    return 0;
  endfunction

  function shr_line_t read_line(longint unsigned addr);
    if (lines.exists(addr >> 6)) return lines[addr>>6];
    if (parent != null) return parent.read_line(addr);
    return hash_line(addr);
  endfunction

  function void write_line(longint unsigned addr, shr_line_t line);
    lines[addr>>6] = line;
  endfunction

  function void clear();
    lines.delete();
    read_errors.delete();
    write_errors.delete();
  endfunction

  // SMALL ACCESSES
  function logic [7:0] read_byte(longint unsigned addr);
    shr_line_t line;
    line = read_line(addr);
    return line[(addr%64)*8+:8];
  endfunction

  function void write_byte(longint unsigned addr, logic [7:0] value);
    shr_line_t line;
    line = read_line(addr);
    line[(addr%64)*8+:8] = value;
    lines[addr>>6] = line;
  endfunction

  function logic [15:0] read_half(longint unsigned addr);
    shr_line_t line;
    line = read_line(addr);
    return line[(addr%64)*8+:16];
  endfunction

  function void write_half(longint unsigned addr, logic [15:0] value);
    shr_line_t line;
    line = read_line(addr);
    line[(addr%64)*8+:16] = value;
    lines[addr>>6] = line;
  endfunction

  function logic [31:0] read_word(longint unsigned addr);
    shr_line_t line;
    line = read_line(addr);
    return line[(addr%64)*8+:32];
  endfunction

  function void write_word(longint unsigned addr, logic [31:0] value);
    shr_line_t line;
    line = read_line(addr);
    line[(addr%64)*8+:32] = value;
    lines[addr>>6] = line;
  endfunction

  // ERROR RANGES
  function void add_read_error(longint unsigned base, longint unsigned bytes, logic [1:0] resp);
    shr_error_range_t range;
    range.base  = base;
    range.limit = base + bytes;
    range.resp  = resp;
    read_errors.push_back(range);
  endfunction

  function void add_write_error(longint unsigned base, longint unsigned bytes, logic [1:0] resp);
    shr_error_range_t range;
    range.base  = base;
    range.limit = base + bytes;
    range.resp  = resp;
    write_errors.push_back(range);
  endfunction

  // Response of one beat; the first matching range decides.
  function logic [1:0] read_resp(longint unsigned addr);
    if (parent != null) return parent.read_resp(addr);
    foreach (read_errors[i]) begin
      if (addr >= read_errors[i].base && addr < read_errors[i].limit) return read_errors[i].resp;
    end
    return 2'b00;
  endfunction

  function logic [1:0] write_resp(longint unsigned addr);
    if (parent != null) return parent.write_resp(addr);
    foreach (write_errors[i]) begin
      if (addr >= write_errors[i].base && addr < write_errors[i].limit) return write_errors[i].resp;
    end
    return 2'b00;
  endfunction

  // First failing beat of a burst decides its response.
  function logic [1:0] burst_read_resp(longint unsigned addr, int beats);
    logic [1:0] resp;
    for (int beat = 0; beat < beats; beat++) begin
      resp = read_resp(addr + 64 * beat);
      if (resp != 2'b00) return resp;
    end
    return 2'b00;
  endfunction

  function logic [1:0] burst_write_resp(longint unsigned addr, int beats);
    logic [1:0] resp;
    for (int beat = 0; beat < beats; beat++) begin
      resp = write_resp(addr + 64 * beat);
      if (resp != 2'b00) return resp;
    end
    return 2'b00;
  endfunction

endclass
