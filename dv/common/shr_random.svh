// Seeded generator that gives the same sequence in every simulator.
class shr_random;
  longint unsigned state;

  function new(longint unsigned seed);
    state = seed;
  endfunction

  function longint unsigned next();
    state = state + 64'h9e37_79b9_7f4a_7c15;
    return shr_memory_image::mix(state);
  endfunction

  function int below(int limit);
    if (limit <= 1) return 0;
    return int'(next() % longint'(limit));
  endfunction

  function int range(int low, int high);
    return low + below(high - low + 1);
  endfunction

  function bit chance(int percent);
    return below(100) < percent;
  endfunction

  // BF16 with random sign and mantissa, biased exponent low to low + span - 1
  function logic [15:0] bf16(int exponent_low, int span, bit negative_only = 0);
    logic [15:0] value;
    longint unsigned bits;
    bits = next();
    value[15] = negative_only ? 1'b1 : bits[0];
    value[14:7] = 8'(exponent_low + below(span));
    value[6:0] = bits[8+:7];
    return value;
  endfunction

  // Mostly ordinary values with zeros, subnormals, infinities and NaNs mixed in
  function logic [15:0] special_bf16(bit finite_only = 0);
    logic [15:0] value;
    value = 16'(next());
    case (below(
        finite_only ? 2 : 10
    ))
      0: value[14:0] = 15'h0000;
      1: value[14:7] = 8'h00;
      2: value[14:0] = 15'h7f80;
      3: value[14:7] = 8'hff;
      default: value[14:7] = 8'(120 + below(10));
    endcase
    return value;
  endfunction
endclass
