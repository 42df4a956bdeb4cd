// Combinational floating-point helpers shared by the datapath units.
package shr_fp_pkg;
  import shr_pkg::*;

  // CELL LATENCIES
  // Cycles from in_valid to out_valid; the units size their delay lines from these.
  localparam int unsigned FP32_ADD_LATENCY = 3;  // shr_fp32_add
  localparam int unsigned FP32_ADD_ROUND_LATENCY = 4;  // shr_fp32_add with ROUND_STAGE set
  localparam int unsigned FP32_MUL_LATENCY = 3;  // shr_fp32_mul
  localparam int unsigned LANE_MUL_LATENCY = 4;  // shr_lane_mul

  // FIELDS
  localparam int unsigned FP32_EXP_W = 8;
  localparam int unsigned FP32_FRAC_W = 23;
  localparam int unsigned FP32_BIAS = 127;
  localparam logic [FP32_EXP_W-1:0] EXP_MAX = 8'hff;

  // Integers of the running maximum
  localparam int unsigned INT_W = 10;
  typedef logic signed [INT_W-1:0] fp_int_t;
  localparam fp_int_t INT_MIN = -10'sd512;
  localparam fp_int_t INT_MAX = 10'sd511;

  // FP32 CLASSIFY
  // These take the whole value so that callers need not slice it, and some look at no sign bit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp32_is_nan(input fp32_t x);
    return x[30:23] == EXP_MAX && x[22:0] != '0;
  endfunction

  function automatic logic fp32_is_inf(input fp32_t x);
    return x[30:23] == EXP_MAX && x[22:0] == '0;
  endfunction

  // Subnormals count as zero.
  function automatic logic fp32_is_zero(input fp32_t x);
    return x[30:23] == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Subnormal to signed zero, NaN to the canonical NaN
  function automatic fp32_t fp32_flush(input fp32_t x);
    if (fp32_is_nan(x)) return FP32_QNAN;
    if (fp32_is_zero(x)) return {x[31], 31'd0};
    return x;
  endfunction

  // Maps a flushed value to an unsigned key that orders like the value, with -0 below +0.
  function automatic logic [31:0] fp32_order_key(input fp32_t x);
    return x[31] ? ~x : {1'b1, x[30:0]};
  endfunction

  // MAXIMUM AND RANKING
  function automatic fp32_t fp32_max(input fp32_t a, input fp32_t b);
    fp32_t a_flush;
    fp32_t b_flush;
    a_flush = fp32_flush(a);
    b_flush = fp32_flush(b);
    if (fp32_is_nan(a_flush) || fp32_is_nan(b_flush)) return FP32_QNAN;
    return fp32_order_key(a_flush) >= fp32_order_key(b_flush) ? a_flush : b_flush;
  endfunction

  // True when a strictly outranks b: NaN below every number, two NaNs equal, +0 equal to -0.
  function automatic logic fp32_ranks_above(input fp32_t a, input fp32_t b);
    fp32_t a_flush;
    fp32_t b_flush;
    a_flush = fp32_flush(a);
    b_flush = fp32_flush(b);
    if (fp32_is_nan(a_flush)) return 1'b0;
    if (fp32_is_nan(b_flush)) return 1'b1;
    if (fp32_is_zero(a_flush)) a_flush = '0;
    if (fp32_is_zero(b_flush)) b_flush = '0;
    return fp32_order_key(a_flush) > fp32_order_key(b_flush);
  endfunction

  // BF16 CONVERSIONS
  function automatic fp32_t bf16_to_fp32(input bf16_t x);
    if (x[14:7] == EXP_MAX && x[6:0] != '0) return FP32_QNAN;
    if (x[14:7] == '0) return {x[15], 31'd0};
    return {x, 16'h0000};
  endfunction

  // Round to nearest even. A carry out of the largest finite value lands on infinity.
  function automatic bf16_t fp32_to_bf16(input fp32_t x);
    logic round_up;
    if (fp32_is_nan(x)) return BF16_QNAN;
    if (fp32_is_zero(x)) return {x[31], 15'd0};
    if (fp32_is_inf(x)) return x[31:16];
    round_up = x[15] && (x[14:0] != '0 || x[16]);
    return x[31:16] + {15'd0, round_up};
  endfunction

  // RESCALE
  // Multiply by 2^-shift through the exponent alone.
  function automatic fp32_t fp32_rescale(input fp32_t x, input logic [7:0] shift);
    logic signed [FP32_EXP_W+1:0] exponent;
    if (x[30:23] == EXP_MAX) return x;
    exponent = $signed({2'b00, x[30:23]}) - $signed({2'b00, shift});
    if (exponent <= 0) return {x[31], 31'd0};
    return {x[31], exponent[FP32_EXP_W-1:0], x[22:0]};
  endfunction

  // INTEGER CONVERSIONS
  // Ceiling clamped to [-512, 511]. NaN gives -512, the same as -Inf; callers drop NaN before this.
  function automatic fp_int_t fp32_ceil_clamp(input fp32_t x);
    logic [FP32_EXP_W-1:0] exponent;
    logic [32:0] fixed;  // 10 integer bits, 23 fraction bits
    logic [INT_W-1:0] whole;
    logic fraction;
    logic [INT_W:0] ceiling;
    exponent = x[30:23];
    if (fp32_is_nan(x)) return INT_MIN;
    if (exponent == '0) return '0;
    if (exponent >= FP32_EXP_W'(FP32_BIAS + INT_W - 1)) return x[31] ? INT_MIN : INT_MAX;
    if (exponent < FP32_EXP_W'(FP32_BIAS)) begin
      whole = '0;
      fraction = 1'b1;
    end else begin
      fixed = {9'd0, 1'b1, x[22:0]} << (exponent - FP32_EXP_W'(FP32_BIAS));
      whole = fixed[32:23];
      fraction = fixed[22:0] != '0;
    end
    if (x[31]) return -$signed(whole);
    ceiling = {1'b0, whole} + {{INT_W{1'b0}}, fraction};
    return ceiling > (INT_W + 1)'(INT_MAX) ? INT_MAX : fp_int_t'(ceiling);
  endfunction

  // Exact for every value of fp_int_t.
  function automatic fp32_t int_to_fp32(input fp_int_t value);
    logic [INT_W-1:0] magnitude;
    logic [FP32_EXP_W-1:0] exponent;
    logic [FP32_FRAC_W-1:0] fraction;
    int unsigned top;
    if (value == '0) return '0;
    magnitude = value[INT_W-1] ? INT_W'(-value) : INT_W'(value);
    top = 0;
    for (int unsigned bit_index = 0; bit_index < INT_W; bit_index++) begin
      if (magnitude[bit_index]) top = bit_index;
    end
    exponent = FP32_EXP_W'(FP32_BIAS + top);
    fraction = FP32_FRAC_W'({magnitude, {FP32_FRAC_W{1'b0}}} >> top);
    return {value[INT_W-1], exponent, fraction};
  endfunction

  // BF16 MINIMUM AND MAXIMUM
  function automatic bf16_t bf16_flush(input bf16_t x);
    if (x[14:7] == EXP_MAX && x[6:0] != '0) return BF16_QNAN;
    if (x[14:7] == '0) return {x[15], 15'd0};
    return x;
  endfunction

  function automatic logic [15:0] bf16_order_key(input bf16_t x);
    return x[15] ? ~x : {1'b1, x[14:0]};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bf16_is_nan(input bf16_t x);
    return x[14:7] == EXP_MAX && x[6:0] != '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bf16_t bf16_min(input bf16_t a, input bf16_t b);
    bf16_t a_flush;
    bf16_t b_flush;
    a_flush = bf16_flush(a);
    b_flush = bf16_flush(b);
    if (bf16_is_nan(a_flush) || bf16_is_nan(b_flush)) return BF16_QNAN;
    return bf16_order_key(a_flush) <= bf16_order_key(b_flush) ? a_flush : b_flush;
  endfunction

  function automatic bf16_t bf16_max(input bf16_t a, input bf16_t b);
    bf16_t a_flush;
    bf16_t b_flush;
    a_flush = bf16_flush(a);
    b_flush = bf16_flush(b);
    if (bf16_is_nan(a_flush) || bf16_is_nan(b_flush)) return BF16_QNAN;
    return bf16_order_key(a_flush) >= bf16_order_key(b_flush) ? a_flush : b_flush;
  endfunction

endpackage
