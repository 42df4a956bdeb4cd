// Bit-level FP32 and BF16 operators of the engine, written with integers.
class shr_ref_fp;

  typedef logic [127:0] wide_t;

  // OPERAND CLASSES
  localparam int KIND_ZERO = 0;
  localparam int KIND_NORMAL = 1;
  localparam int KIND_INF = 2;
  localparam int KIND_NAN = 3;

  localparam logic [31:0] FP32_ONE = 32'h3f80_0000;
  localparam logic [31:0] FP32_TWO = 32'h4000_0000;
  localparam logic [31:0] FP32_INF = 32'h7f80_0000;
  localparam logic [31:0] FP32_NEG_INF = 32'hff80_0000;
  localparam logic [31:0] FP32_NAN = 32'h7fc0_0000;
  localparam logic [15:0] BF16_NAN = 16'h7fc0;
  localparam logic [31:0] SCALE_C = 32'h3e02_93ee;

  // TABLES
  static longint unsigned exp2_table[64];
  static longint unsigned recip_table[128];
  static bit tables_ready = 0;

  static function void build_tables();
    real scaled;
    longint unsigned divisor;
    if (tables_ready) return;
    for (int i = 0; i < 64; i++) begin
      scaled = (2.0 ** (i / 64.0)) * 1073741824.0;
      exp2_table[i] = longint'(scaled);
    end

    // round(2^32 / divisor) with an odd divisor has no tie
    for (int i = 0; i < 128; i++) begin
      divisor = 257 + 2 * i;
      recip_table[i] = ((64'd1 << 33) + divisor) / (2 * divisor);
    end
    tables_ready = 1;
  endfunction

  // DECODE
  static function int kind_of(logic [31:0] x);
    if (x[30:23] == 8'hff) return (x[22:0] != 0) ? KIND_NAN : KIND_INF;
    if (x[30:23] == 8'h00) return KIND_ZERO;
    return KIND_NORMAL;
  endfunction

  // Subnormals become zero of their sign and NaNs become canonical.
  static function logic [31:0] clean(logic [31:0] x);
    case (kind_of(
        x
    ))
      KIND_NAN:  return FP32_NAN;
      KIND_ZERO: return {x[31], 31'd0};
      default:   return x;
    endcase
  endfunction

  static function logic [31:0] widen(logic [15:0] x);
    return clean({x, 16'd0});
  endfunction

  static function logic [15:0] clean_bf16(logic [15:0] x);
    logic [31:0] wide;
    wide = widen(x);
    return wide[31:16];
  endfunction

  static function int msb_index(wide_t x);
    int position;
    position = 0;
    if (x[127:64] != 0) begin
      position += 64;
      x = x >> 64;
    end
    if (x[63:32] != 0) begin
      position += 32;
      x = x >> 32;
    end
    if (x[31:16] != 0) begin
      position += 16;
      x = x >> 16;
    end
    if (x[15:8] != 0) begin
      position += 8;
      x = x >> 8;
    end
    if (x[7:4] != 0) begin
      position += 4;
      x = x >> 4;
    end
    if (x[3:2] != 0) begin
      position += 2;
      x = x >> 2;
    end
    if (x[1] != 0) position += 1;
    return position;
  endfunction

  // ROUNDING
  // Rounds magnitude * 2^scale to precision significant bits, nearest even, with
  // an unbounded exponent, then applies the range rules. Precision 8 gives a
  // BF16 value in the upper half of the result.
  static function logic [31:0] round_pack(bit sign, int scale, wide_t magnitude, int precision);
    int top;
    int shift;
    int biased;
    wide_t kept;
    wide_t rest;
    wide_t half;
    logic [22:0] fraction;
    if (magnitude == 0) return {sign, 31'd0};
    top   = msb_index(magnitude);
    shift = top - (precision - 1);
    if (shift > 0) begin
      kept = magnitude >> shift;
      rest = magnitude & ((wide_t'(1) << shift) - 1);
      half = wide_t'(1) << (shift - 1);
      if (rest > half || (rest == half && kept[0])) kept = kept + 1;
      if ((kept >> precision) != 0) begin
        kept = kept >> 1;
        top  = top + 1;
      end
    end else begin
      kept = magnitude << (-shift);
    end
    biased = top + scale + 127;
    if (biased >= 255) return {sign, 8'hff, 23'd0};
    if (biased <= 0) return {sign, 31'd0};
    fraction = 23'(kept << (24 - precision));
    return {sign, 8'(biased), fraction};
  endfunction

  static function logic [31:0] from_int(int value);
    wide_t magnitude;
    magnitude = wide_t'(value < 0 ? -value : value);
    return round_pack(value < 0, 0, magnitude, 24);
  endfunction

  // OPERATORS
  static function logic [31:0] add(logic [31:0] a, logic [31:0] b);
    int kind_a;
    int kind_b;
    int exponent_a;
    int exponent_b;
    int distance;
    logic [23:0] significand_a;
    logic [23:0] significand_b;
    logic [31:0] swap;
    wide_t larger;
    wide_t smaller;
    wide_t total;
    a = clean(a);
    b = clean(b);
    kind_a = kind_of(a);
    kind_b = kind_of(b);
    if (kind_a == KIND_NAN || kind_b == KIND_NAN) return FP32_NAN;
    if (kind_a == KIND_INF && kind_b == KIND_INF) return (a[31] != b[31]) ? FP32_NAN : a;
    if (kind_a == KIND_INF) return a;
    if (kind_b == KIND_INF) return b;
    if (kind_a == KIND_ZERO && kind_b == KIND_ZERO) return {a[31] & b[31], 31'd0};
    if (kind_a == KIND_ZERO) return b;
    if (kind_b == KIND_ZERO) return a;

    // larger magnitude first
    if (a[30:0] < b[30:0]) begin
      swap = a;
      a = b;
      b = swap;
    end
    exponent_a = int'(a[30:23]);
    exponent_b = int'(b[30:23]);
    significand_a = {1'b1, a[22:0]};
    significand_b = {1'b1, b[22:0]};
    distance = exponent_a - exponent_b;
    larger = wide_t'(significand_a) << 70;

    // a far smaller operand only matters as a sticky bit below the round position
    if (distance > 70) smaller = wide_t'(1);
    else smaller = (wide_t'(significand_b) << 70) >> distance;

    if (a[31] == b[31]) total = larger + smaller;
    else total = larger - smaller;
    if (total == 0) return 32'd0;
    return round_pack(a[31], exponent_a - 150 - 70, total, 24);
  endfunction

  static function logic [31:0] negate(logic [31:0] a);
    return {~a[31], a[30:0]};
  endfunction

  // Exact product of two cleaned operands, or a special result.
  static function bit product(logic [31:0] a, logic [31:0] b, output logic [31:0] special,
                              output wide_t magnitude, output int scale);
    int kind_a;
    int kind_b;
    bit sign;
    a = clean(a);
    b = clean(b);
    kind_a = kind_of(a);
    kind_b = kind_of(b);
    sign = a[31] ^ b[31];
    magnitude = 0;
    scale = 0;
    special = 0;
    if (kind_a == KIND_NAN || kind_b == KIND_NAN) begin
      special = FP32_NAN;
      return 1;
    end
    if ((kind_a == KIND_INF && kind_b == KIND_ZERO) || (kind_a == KIND_ZERO && kind_b == KIND_INF))
    begin
      special = FP32_NAN;
      return 1;
    end
    if (kind_a == KIND_INF || kind_b == KIND_INF) begin
      special = {sign, 8'hff, 23'd0};
      return 1;
    end
    if (kind_a == KIND_ZERO || kind_b == KIND_ZERO) begin
      special = {sign, 31'd0};
      return 1;
    end
    magnitude = wide_t'({1'b1, a[22:0]}) * wide_t'({1'b1, b[22:0]});
    scale = int'(a[30:23]) - 150 + int'(b[30:23]) - 150;
    return 0;
  endfunction

  static function logic [31:0] mul(logic [31:0] a, logic [31:0] b);
    logic [31:0] special;
    wide_t magnitude;
    int scale;
    if (product(a, b, special, magnitude, scale)) return special;
    return round_pack(a[31] ^ b[31], scale, magnitude, 24);
  endfunction

  static function logic [15:0] mul_bf16(logic [31:0] a, logic [31:0] b);
    logic [31:0] special;
    logic [31:0] result;
    wide_t magnitude;
    int scale;
    if (product(a, b, special, magnitude, scale)) begin
      return (special == FP32_NAN) ? BF16_NAN : special[31:16];
    end
    result = round_pack(a[31] ^ b[31], scale, magnitude, 8);
    return result[31:16];
  endfunction

  // Order with -0 below +0, for cleaned non-NaN values.
  static function bit greater(logic [31:0] a, logic [31:0] b);
    if (a[31] != b[31]) return b[31];
    if (a[31] == 1'b0) return a[30:0] > b[30:0];
    return a[30:0] < b[30:0];
  endfunction

  static function logic [31:0] max(logic [31:0] a, logic [31:0] b);
    a = clean(a);
    b = clean(b);
    if (kind_of(a) == KIND_NAN || kind_of(b) == KIND_NAN) return FP32_NAN;
    return greater(b, a) ? b : a;
  endfunction

  static function logic [31:0] rescale(logic [31:0] x, int shift);
    x = clean(x);
    if (kind_of(x) != KIND_NORMAL) return x;
    if (int'(x[30:23]) - shift <= 0) return {x[31], 31'd0};
    return {x[31], 8'(int'(x[30:23]) - shift), x[22:0]};
  endfunction

  static function logic [31:0] exp2(logic [31:0] x);
    longint fixed;
    longint whole;
    longint unsigned fraction;
    longint unsigned index;
    longint unsigned remainder;
    longint unsigned u;
    longint unsigned w;
    longint unsigned mantissa;
    int exponent;
    logic [23:0] significand;
    build_tables();
    x = clean(x);
    if (kind_of(x) == KIND_NAN) return FP32_NAN;
    if (!x[31] && x[30:0] >= 31'h4300_0000) return FP32_INF;  // x >= 128
    if (x[31] && x[30:0] > 31'h42fe_0000) return 32'd0;  // x < -127
    if (kind_of(x) == KIND_ZERO) begin
      fixed = 0;
    end else begin
      // floor(x * 2^23) from the significand and exponent
      significand = {1'b1, x[22:0]};
      exponent = int'(x[30:23]) - 127;
      if (exponent >= 0) begin
        fixed = longint'(significand) << exponent;
        if (x[31]) fixed = -fixed;
      end else if (!x[31]) begin
        fixed = (-exponent >= 32) ? 0 : longint'(significand) >> (-exponent);
      end else if (-exponent >= 25) begin
        fixed = -1;
      end else begin
        fixed = -((longint'(significand) + (longint'(1) << (-exponent)) - 1) >>> (-exponent));
      end
    end
    whole = fixed >>> 23;
    fraction = longint'(fixed) & 64'h7f_ffff;
    index = fraction >> 17;
    remainder = fraction & 64'h1_ffff;
    u = (remainder * 64'd2977044472) >> 25;
    w = (64'd1 << 30) + u + ((u * u) >> 31);
    mantissa = (exp2_table[index] * w) >> 30;
    return round_pack(0, int'(whole) - 30, wide_t'(mantissa), 24);
  endfunction

  static function logic [31:0] reciprocal(logic [31:0] l);
    logic [31:0] seed;
    logic [31:0] correction;
    int exponent;
    build_tables();
    l = clean(l);
    case (kind_of(
        l
    ))
      KIND_ZERO: return FP32_INF;
      KIND_INF:  return 32'd0;
      KIND_NAN:  return FP32_NAN;
      default:   ;
    endcase
    exponent = 253 - int'(l[30:23]);
    if (exponent <= 0) seed = {l[31], 31'd0};
    else seed = {l[31], 8'(exponent), 23'(recip_table[l[22:16]])};
    correction = add(FP32_TWO, negate(mul(l, seed)));
    return mul(seed, correction);
  endfunction

  // Ceiling of a page maximum, clamped to the running-maximum range.
  static function int ceil_clamped(logic [31:0] x);
    int exponent;
    longint magnitude;
    longint whole;
    x = clean(x);
    if (kind_of(x) == KIND_INF) return x[31] ? -512 : 511;
    if (kind_of(x) == KIND_ZERO) return 0;
    exponent = int'(x[30:23]) - 150;
    if (exponent >= -14) return x[31] ? -512 : 511;  // |x| >= 512
    magnitude = longint'({1'b1, x[22:0]});
    if (exponent >= 0) begin
      whole = magnitude << exponent;
      return x[31] ? -int'(whole) : int'(whole);
    end
    if (-exponent >= 40) whole = 0;
    else whole = magnitude >> (-exponent);
    if (!x[31]) begin
      if (-exponent < 40 && (whole << (-exponent)) != magnitude) whole = whole + 1;
      else if (-exponent >= 40) whole = 1;
      return int'(whole);
    end
    return -int'(whole);
  endfunction

  // BF16 ORDER FOR THE APPEND MERGE
  // NaN wins either way; -0 is below +0.
  static function logic [15:0] min_bf16(logic [15:0] a, logic [15:0] b);
    a = clean_bf16(a);
    b = clean_bf16(b);
    if (a == BF16_NAN || b == BF16_NAN) return BF16_NAN;
    return greater({a, 16'd0}, {b, 16'd0}) ? b : a;
  endfunction

  static function logic [15:0] max_bf16(logic [15:0] a, logic [15:0] b);
    a = clean_bf16(a);
    b = clean_bf16(b);
    if (a == BF16_NAN || b == BF16_NAN) return BF16_NAN;
    return greater({b, 16'd0}, {a, 16'd0}) ? b : a;
  endfunction

  // SELECTION ORDER
  // Score a ranks above score b: NaN lowest, zeros equal, lower page on ties.
  static function bit ranks_above(logic [31:0] score_a, int page_a, logic [31:0] score_b,
                                  int page_b);
    bit nan_a;
    bit nan_b;
    score_a = clean(score_a);
    score_b = clean(score_b);
    nan_a   = kind_of(score_a) == KIND_NAN;
    nan_b   = kind_of(score_b) == KIND_NAN;
    if (kind_of(score_a) == KIND_ZERO) score_a = 32'd0;
    if (kind_of(score_b) == KIND_ZERO) score_b = 32'd0;
    if (nan_a != nan_b) return nan_b;
    if (!nan_a && score_a != score_b) return greater(score_a, score_b);
    return page_a < page_b;
  endfunction

  // DOUBLE VIEW
  static function real to_real(logic [31:0] x);
    x = clean(x);
    case (kind_of(
        x
    ))
      KIND_ZERO: return 0.0;
      KIND_INF:  return x[31] ? -1.0e308 * 10.0 : 1.0e308 * 10.0;
      default:   ;
    endcase
    return $bitstoreal({x[31], 11'(int'(x[30:23]) - 127 + 1023), x[22:0], 29'd0});
  endfunction

endclass
