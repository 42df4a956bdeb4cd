// Seeded stimulus for the quantizer's testbenches: generator, line memory and BF16 halves.
package shr_kvq_stim_pkg;

  import shr_kvq_model_pkg::*;

  // GENERATOR
  class shr_kvq_random;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h2545_f491_4f6c_dd1d;
    endfunction

    static function longint unsigned mix(longint unsigned value);
      longint unsigned z;
      z = value + 64'h9e37_79b9_7f4a_7c15;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    function longint unsigned next();
      state += 64'h9e37_79b9_7f4a_7c15;
      return mix(state);
    endfunction

    function int below(int limit);
      return int'(next() % longint'(limit));
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // LINE MEMORY
  // Lines never written hold BF16 values near 1.0 hashed from the address.
  class shr_kvq_line_memory extends shr_kvq_mem_view;
    shr_kvq_line_t lines[longint unsigned];
    logic [1:0] read_resps[longint unsigned];  // by line
    logic [1:0] write_resps[longint unsigned];  // by first line of a burst
    longint unsigned seed;

    function new(longint unsigned seed);
      this.seed = seed;
    endfunction

    function shr_kvq_line_t hashed_line(longint unsigned addr);
      shr_kvq_line_t   line;
      longint unsigned bits;
      for (int lane = 0; lane < 32; lane++) begin
        bits = shr_kvq_random::mix(seed ^ addr ^ (longint'(lane) << 48));
        line[16*lane+:16] = {bits[0], 8'(120 + bits[12:9]), bits[8:2]};
      end
      return line;
    endfunction

    virtual function shr_kvq_line_t read_line(longint unsigned addr);
      if (lines.exists(addr)) return lines[addr];
      return hashed_line(addr);
    endfunction

    virtual function logic [1:0] read_resp(longint unsigned addr);
      if (read_resps.exists(addr)) return read_resps[addr];
      return 2'b00;
    endfunction

    virtual function logic [1:0] write_resp(longint unsigned addr);
      if (write_resps.exists(addr)) return write_resps[addr];
      return 2'b00;
    endfunction

    function void write_line(longint unsigned addr, shr_kvq_line_t data);
      lines[addr] = data;
    endfunction

    function void write_half(longint unsigned first, const ref shr_kvq_half_t values);
      shr_kvq_line_t line;
      for (int word = 0; word < 64; word++) begin
        for (int lane = 0; lane < 32; lane++) line[16*lane+:16] = values[word/4][32*(word%4)+lane];
        lines[first+64*word] = line;
      end
    endfunction

    function void write_entry(longint unsigned table_addr, int index, logic [31:0] frame);
      longint unsigned addr;
      shr_kvq_line_t   line;
      addr = (table_addr + 4 * index) & ~longint'(63);
      line = lines.exists(addr) ? lines[addr] : '0;
      line[32*(index%16)+:32] = frame;
      lines[addr] = line;
    endfunction
  endclass

  // BF16 HALVES
  class shr_kvq_values;

    static function logic [15:0] bf16(bit sign, int exponent, int fraction);
      return {sign, 8'(exponent), 7'(fraction)};
    endfunction

    static function logic [15:0] special(shr_kvq_random rng);
      bit sign;
      sign = rng.chance(50);
      case (rng.below(
          6
      ))
        0: return bf16(sign, 255, 0);
        1: return bf16(sign, 255, rng.range(1, 127));
        2: return bf16(sign, 255, 64);
        3: return bf16(sign, 0, 0);
        default: return bf16(sign, 0, rng.range(1, 127));
      endcase
    endfunction

    // A value of the half whose code is a tie, or a near tie, at a random rounding
    // position, for the scale set by an anchor of fraction 0x60.
    static function logic [15:0] tie(shr_kvq_random rng, shr_kvq_format_e format, int scale);
      int mantissa_bits;
      int emax;
      int min_exponent;
      int target;
      int drop;
      int significand;
      int exponent;
      mantissa_bits = format == KVQ_E5M2 ? 2 : 3;
      emax = format == KVQ_E5M2 ? 15 : 8;
      min_exponent = format == KVQ_E5M2 ? -14 : -6;
      target = rng.range(min_exponent - mantissa_bits - 2, emax);
      exponent = target + 127 + scale;
      if (exponent < 1 || exponent > 254) return bf16(rng.chance(50), 0, 0);
      drop = 7 - mantissa_bits;
      if (target < min_exponent) drop += min_exponent - target;
      if (drop >= 8) begin
        significand = drop == 8 ? 128 : 128 + rng.below(128);
      end else begin
        significand = ((rng.range(1 << (7 - drop), (1 << (8 - drop)) - 1)) << drop) |
            (1 << (drop - 1));
        if (rng.chance(20)) significand += rng.chance(50) ? 1 : -1;
        if (significand < 128) significand = 128;
        if (significand > 255) significand = 255;
      end
      if (target == emax && significand > 128 + 'h60) significand = 128 + 'h60;
      return bf16(rng.chance(50), exponent, significand - 128);
    endfunction

    // Fills a half by profile. Masked tokens get values that would change the
    // scale or summary if they were not masked.
    static function void fill(shr_kvq_random rng, string profile, shr_kvq_format_e format,
                              int tokens, ref shr_kvq_half_t values);
      int center;
      int scale;
      int emax;
      logic [15:0] value;
      emax   = format == KVQ_E5M2 ? 15 : 8;
      center = 127 + rng.range(-30, 30);
      scale  = center - 127 - emax;
      for (int token = 0; token < 16; token++) begin
        for (int channel = 0; channel < 128; channel++) begin
          case (profile)
            "wide": value = bf16(rng.chance(50), rng.range(1, 254), rng.below(128));
            "special":
            value = rng.chance(10) ? special(rng) :
                bf16(rng.chance(50), center + rng.range(-12, 0), rng.below(128));
            "subnormal": value = bf16(rng.chance(50), 0, rng.chance(10) ? 0 : rng.below(128));
            "nonfinite":
            value = rng.chance(70) ?
                bf16(rng.chance(50), 255, rng.chance(50) ? 0 : rng.below(128)) : special(rng);
            "ties": value = tie(rng, format, scale);
            "underflow": value = bf16(rng.chance(50), center - rng.range(0, 26), rng.below(128));
            "largest": value = bf16(rng.chance(50), rng.range(240, 254), rng.below(128));
            "tiny":
            value = rng.chance(20) ? special(rng) :
                bf16(rng.chance(50), rng.range(1, 6), rng.below(128));
            "edge60", "edge61":
            value = bf16(rng.chance(50), center - rng.range(0, 8), rng.below(96));
            "negative": value = bf16(1'b1, center + rng.range(-8, 0), rng.below(128));
            default: value = bf16(rng.chance(50), center + rng.range(-12, 0), rng.below(128));
          endcase
          values[token][channel] = value;
        end
      end

      // Anchors that fix the largest magnitude
      case (profile)
        "ties", "edge60":
        values[rng.below(tokens)][rng.below(128)] = bf16(rng.chance(50), center, 'h60);
        "edge61": values[rng.below(tokens)][rng.below(128)] = bf16(rng.chance(50), center, 'h61);
        "largest": begin
          values[rng.below(tokens)][rng.below(128)] = bf16(rng.chance(50), 254, 127);
          values[rng.below(tokens)][rng.below(128)] = bf16(rng.chance(50), 254, 'h60);
          values[rng.below(tokens)][rng.below(128)] = bf16(rng.chance(50), 254, 'h61);
        end
        default: ;
      endcase

      // Masked tokens
      for (int token = tokens; token < 16; token++) begin
        for (int channel = 0; channel < 128; channel++) begin
          case (rng.below(
              4
          ))
            0: values[token][channel] = bf16(rng.chance(50), 254, 127);
            1: values[token][channel] = bf16(rng.chance(50), 255, 0);
            2: values[token][channel] = bf16(rng.chance(50), 255, rng.range(1, 127));
            default:
            values[token][channel] = bf16(rng.chance(50), rng.range(1, 254), rng.below(128));
          endcase
        end
      end
    endfunction

  endclass

endpackage
