// Three-stage FP32 adder, round to nearest even, subnormals flushed to zero.
module shr_fp32_add
  import shr_pkg::*;
  import shr_fp_pkg::*;
#(
    parameter bit ROUND_STAGE = 1'b0  // increment and pack in a fourth stage
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,   // operands load only with this
    input  fp32_t in_a,
    input  fp32_t in_b,
    output logic  out_valid,  // three cycles after in_valid, four with ROUND_STAGE
    output fp32_t out_sum
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned EXT_W = SIG_W + 3;  // significand, guard, round, sticky
  localparam int unsigned SUM_W = EXT_W + 1;  // with carry
  localparam int unsigned SHIFT_W = 5;  // shifts of 32 places or more are cut to 31
  localparam int unsigned LZ_W = $clog2(SUM_W + 1);
  localparam int unsigned NORM_EXP_W = EXP_W + 2;  // signed, holds underflow and overflow

  // Zeros below the lowest one of a value that is never zero
  function automatic logic [SHIFT_W-1:0] trailing_zeros(input logic [SIG_W-1:0] value);
    trailing_zeros = '0;
    for (int bit_index = SIG_W - 1; bit_index >= 0; bit_index--) begin
      if (value[bit_index]) trailing_zeros = SHIFT_W'(bit_index);
    end
  endfunction

  // OPERAND FLOPS
  logic  valid_s0;
  fp32_t a_s0;
  fp32_t b_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s0 <= 1'b0;
    else valid_s0 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_s0 <= in_a;
      b_s0 <= in_b;
    end
  end

  // STAGE 1: CLASSIFY
  logic a_zero_s0;
  logic b_zero_s0;
  logic a_inf_s0;
  logic b_inf_s0;
  logic a_nan_s0;
  logic b_nan_s0;
  logic [SIG_W-1:0] a_sig_s0;
  logic [SIG_W-1:0] b_sig_s0;
  logic subtract_s0;

  always_comb begin
    a_zero_s0 = fp32_is_zero(a_s0);
    b_zero_s0 = fp32_is_zero(b_s0);
    a_inf_s0 = fp32_is_inf(a_s0);
    b_inf_s0 = fp32_is_inf(b_s0);
    a_nan_s0 = fp32_is_nan(a_s0);
    b_nan_s0 = fp32_is_nan(b_s0);
    a_sig_s0 = a_zero_s0 ? '0 : {1'b1, a_s0[22:0]};
    b_sig_s0 = b_zero_s0 ? '0 : {1'b1, b_s0[22:0]};
    subtract_s0 = a_s0[31] ^ b_s0[31];
  end

  // STAGE 1: SWAP ON EXPONENT
  logic [EXP_W:0] a_minus_b_s0;
  logic [EXP_W-1:0] b_minus_a_s0;
  logic swap_s0;
  logic [EXP_W-1:0] big_exp_s0;
  logic big_sign_s0;
  logic [SIG_W-1:0] big_sig_s0;
  logic [SIG_W-1:0] small_sig_s0;
  logic [SHIFT_W-1:0] a_shift_s0;  // when a is the smaller operand
  logic [SHIFT_W-1:0] b_shift_s0;
  logic [SHIFT_W-1:0] shift_s0;

  always_comb begin
    a_minus_b_s0 = {1'b0, a_s0[30:23]} - {1'b0, b_s0[30:23]};
    b_minus_a_s0 = b_s0[30:23] - a_s0[30:23];
    swap_s0 = a_minus_b_s0[EXP_W];
    big_exp_s0 = swap_s0 ? b_s0[30:23] : a_s0[30:23];
    big_sign_s0 = swap_s0 ? b_s0[31] : a_s0[31];
    big_sig_s0 = swap_s0 ? b_sig_s0 : a_sig_s0;
    small_sig_s0 = swap_s0 ? a_sig_s0 : b_sig_s0;
    a_shift_s0 = b_minus_a_s0[EXP_W-1:SHIFT_W] != '0 ? '1 : b_minus_a_s0[SHIFT_W-1:0];
    b_shift_s0 = a_minus_b_s0[EXP_W-1:SHIFT_W] != '0 ? '1 : a_minus_b_s0[SHIFT_W-1:0];
    shift_s0 = swap_s0 ? a_shift_s0 : b_shift_s0;
  end

  // STAGE 1: STICKY
  // Bit j of the smaller significand falls below the round bit when j + 3 <= shift. The sticky
  // bit is therefore taken from each operand's trailing zeros and each direction's shift,
  // alongside the swap, because an OR of the shifted-out bits missed the clock.
  logic [SHIFT_W-1:0] a_trailing_s0;
  logic [SHIFT_W-1:0] b_trailing_s0;
  logic a_sticky_s0;
  logic b_sticky_s0;
  logic sticky_s0;

  always_comb begin
    a_trailing_s0 = trailing_zeros({1'b1, a_s0[22:0]});
    b_trailing_s0 = trailing_zeros({1'b1, b_s0[22:0]});
    a_sticky_s0 = !a_zero_s0 && {1'b0, a_shift_s0} >= {1'b0, a_trailing_s0} + (SHIFT_W + 1)'(3);
    b_sticky_s0 = !b_zero_s0 && {1'b0, b_shift_s0} >= {1'b0, b_trailing_s0} + (SHIFT_W + 1)'(3);
    sticky_s0 = swap_s0 ? a_sticky_s0 : b_sticky_s0;
  end

  // STAGE 1: ALIGN
  logic [EXT_W-2:0] small_shifted_s0;  // with guard and round
  logic [EXT_W-1:0] small_aligned_s0;
  logic [EXT_W-1:0] big_ext_s0;

  always_comb begin
    big_ext_s0 = {big_sig_s0, 3'b000};
    small_shifted_s0 = {small_sig_s0, 2'b00} >> shift_s0;
    small_aligned_s0 = {small_shifted_s0, sticky_s0};
  end

  // STAGE 1 FLOPS
  logic valid_s1;
  logic [EXT_W-1:0] big_ext_s1;
  logic [EXT_W-1:0] small_aligned_s1;
  logic subtract_s1;
  logic [EXP_W-1:0] big_exp_s1;
  logic big_sign_s1;
  logic zero_sign_s1;
  logic nan_s1;
  logic inf_s1;
  logic inf_sign_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= valid_s0;
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      big_ext_s1 <= big_ext_s0;
      small_aligned_s1 <= small_aligned_s0;
      subtract_s1 <= subtract_s0;
      big_exp_s1 <= big_exp_s0;
      big_sign_s1 <= big_sign_s0;
      zero_sign_s1 <= a_s0[31] & b_s0[31];
      nan_s1 <= a_nan_s0 || b_nan_s0 || (a_inf_s0 && b_inf_s0 && subtract_s0);
      inf_s1 <= a_inf_s0 || b_inf_s0;
      inf_sign_s1 <= a_inf_s0 ? a_s0[31] : b_s0[31];
    end
  end

  // STAGE 2: ADD
  // A negative difference needs equal exponents, so no bits were shifted out and the reverse
  // subtraction gives its magnitude without a negate stage.
  logic [SUM_W-1:0] main_sum_s1;
  logic [SUM_W-1:0] reverse_sum_s1;
  logic negative_s1;
  logic [SUM_W-1:0] magnitude_s1;

  always_comb begin
    if (subtract_s1) main_sum_s1 = {1'b0, big_ext_s1} - {1'b0, small_aligned_s1};
    else main_sum_s1 = {1'b0, big_ext_s1} + {1'b0, small_aligned_s1};
    reverse_sum_s1 = {1'b0, small_aligned_s1} - {1'b0, big_ext_s1};
    negative_s1 = subtract_s1 && main_sum_s1[SUM_W-1];
    magnitude_s1 = negative_s1 ? reverse_sum_s1 : main_sum_s1;
  end

  // STAGE 2 FLOPS
  logic valid_s2;
  logic [SUM_W-1:0] magnitude_s2;
  logic [EXP_W-1:0] exp_s2;
  logic sign_s2;
  logic zero_sign_s2;
  logic nan_s2;
  logic inf_s2;
  logic inf_sign_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      magnitude_s2 <= magnitude_s1;
      exp_s2 <= big_exp_s1;
      sign_s2 <= big_sign_s1 ^ negative_s1;
      zero_sign_s2 <= zero_sign_s1;
      nan_s2 <= nan_s1;
      inf_s2 <= inf_s1;
      inf_sign_s2 <= inf_sign_s1;
    end
  end

  // STAGE 3: SHORT SHIFT AND ROUND
  // A sum with its leading one at bit 27, 26 or 25 shifts by at most two places and may
  // need rounding. A longer shift only follows a subtraction of operands whose exponents
  // differ by one or less, which is exact, so that path skips the rounder.
  logic [SUM_W-2:0] short_s2;  // below the leading one
  logic signed [NORM_EXP_W-1:0] short_exp_s2;
  logic signed [NORM_EXP_W-1:0] short_exp_up_s2;
  logic round_up_s2;

  always_comb begin
    if (magnitude_s2[SUM_W-1]) begin
      short_s2 = magnitude_s2[SUM_W-2:0];
      short_exp_s2 = $signed({2'b00, exp_s2}) + 1;
      short_exp_up_s2 = $signed({2'b00, exp_s2}) + 2;
    end else if (magnitude_s2[SUM_W-2]) begin
      short_s2 = {magnitude_s2[SUM_W-3:0], 1'b0};
      short_exp_s2 = $signed({2'b00, exp_s2});
      short_exp_up_s2 = $signed({2'b00, exp_s2}) + 1;
    end else begin
      short_s2 = {magnitude_s2[SUM_W-4:0], 2'b00};
      short_exp_s2 = $signed({2'b00, exp_s2}) - 1;
      short_exp_up_s2 = $signed({2'b00, exp_s2});
    end
    round_up_s2 = short_s2[3] && (short_s2[2:0] != '0 || short_s2[4]);
  end

  // STAGE 3: LONG SHIFT
  logic [ LZ_W-1:0] leading_zeros_s2;
  // The leading one and the bits below the fraction are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SUM_W-1:0] long_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_W-1:0] long_exp_s2;  // only packed when in range

  always_comb begin
    leading_zeros_s2 = LZ_W'(SUM_W);
    for (int unsigned bit_index = 0; bit_index < SUM_W; bit_index++) begin
      if (magnitude_s2[bit_index]) leading_zeros_s2 = LZ_W'(SUM_W - 1 - bit_index);
    end
    long_s2 = magnitude_s2 << leading_zeros_s2;
    long_exp_s2 = exp_s2 + EXP_W'(1) - EXP_W'(leading_zeros_s2);
  end

  // STAGE 3: SELECT
  // The short or the long result is chosen before the increment, with the range checks of
  // both exponents that the increment can give. The range tests of a long shift compare the
  // zero count with the exponent, so they do not wait for the shift or the exponent
  // difference. A long shift never overflows, as it moves by three places or more.
  typedef struct packed {
    logic [FRAC_W-1:0] frac;
    logic round_up;
    logic [EXP_W-1:0] exp;
    logic exp_low;
    logic exp_high;
    logic [EXP_W-1:0] exp_up;
    logic exp_up_low;
    logic exp_up_high;
    logic empty;  // the sum is exactly zero
    logic sign;
    logic zero_sign;
    logic not_a_number;
    logic infinite;
    logic infinite_sign;
  } select_t;

  logic long_shift_s2;
  logic long_underflow_s2;
  select_t select_s2;

  always_comb begin
    long_shift_s2 = magnitude_s2[SUM_W-1-:3] == '0;
    long_underflow_s2 = {{(EXP_W - LZ_W) {1'b0}}, leading_zeros_s2} > exp_s2;
    select_s2.frac = long_shift_s2 ? long_s2[SUM_W-2-:FRAC_W] : short_s2[SUM_W-2-:FRAC_W];
    select_s2.round_up = !long_shift_s2 && round_up_s2;
    select_s2.exp = long_shift_s2 ? long_exp_s2 : short_exp_s2[EXP_W-1:0];
    select_s2.exp_low = long_shift_s2 ? long_underflow_s2 : short_exp_s2 <= 0;
    select_s2.exp_high = !long_shift_s2 && short_exp_s2 >= $signed({2'b00, EXP_MAX});
    select_s2.exp_up = short_exp_up_s2[EXP_W-1:0];
    select_s2.exp_up_low = short_exp_up_s2 <= 0;
    select_s2.exp_up_high = short_exp_up_s2 >= $signed({2'b00, EXP_MAX});
    select_s2.empty = magnitude_s2 == '0;
    select_s2.sign = sign_s2;
    select_s2.zero_sign = zero_sign_s2;
    select_s2.not_a_number = nan_s2;
    select_s2.infinite = inf_s2;
    select_s2.infinite_sign = inf_sign_s2;
  end

  // OPTIONAL ROUND STAGE FLOPS
  logic    round_valid;
  select_t round_in;

  if (ROUND_STAGE) begin : g_round_stage
    logic    valid_s3;
    select_t select_s3;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) valid_s3 <= 1'b0;
      else valid_s3 <= valid_s2;
    end

    always_ff @(posedge clk) begin
      if (valid_s2) select_s3 <= select_s2;
    end

    assign round_valid = valid_s3;
    assign round_in = select_s3;
  end else begin : g_no_round_stage
    assign round_valid = valid_s2;
    assign round_in = select_s2;
  end

  // ROUND AND PACK
  logic [FRAC_W:0] rounded;  // with the carry out
  logic exp_low;
  logic exp_high;
  logic [EXP_W-1:0] exp_final;

  always_comb begin
    rounded = {1'b0, round_in.frac} + (FRAC_W + 1)'(round_in.round_up);
    if (rounded[FRAC_W]) begin
      exp_final = round_in.exp_up;
      exp_low   = round_in.exp_up_low;
      exp_high  = round_in.exp_up_high;
    end else begin
      exp_final = round_in.exp;
      exp_low   = round_in.exp_low;
      exp_high  = round_in.exp_high;
    end
    if (round_in.not_a_number) out_sum = FP32_QNAN;
    else if (round_in.infinite) out_sum = {round_in.infinite_sign, EXP_MAX, {FRAC_W{1'b0}}};
    else if (round_in.empty) out_sum = {round_in.zero_sign, 31'd0};
    else if (exp_low) out_sum = {round_in.sign, 31'd0};
    else if (exp_high) out_sum = {round_in.sign, EXP_MAX, {FRAC_W{1'b0}}};
    else out_sum = {round_in.sign, exp_final, rounded[FRAC_W-1:0]};
  end

  assign out_valid = round_valid;

endmodule
