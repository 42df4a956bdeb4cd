// One lane's key and weight: d = l - m, x = d * c, then the key and its table weight.
module shr_topp_lane
  import shr_topp_pkg::*;
  import shr_topp_weight_pkg::*;
  import shr_fp_pkg::FP32_EXP_W;
  import shr_fp_pkg::FP32_FRAC_W;
(
    input logic clk,
    input logic rst_n,

    // OPERANDS
    input logic  arith_load,   // a valid beat of pass 2, 3 or 4
    input fp32_t logit,
    input fp32_t max_negated,  // -m
    input fp32_t scale_s3,     // c of the beat at the multiplier

    // KEY AND WEIGHT STAGES
    input logic lane_valid_s7,
    input logic key_load_s7,
    input logic weight_load_s8,

    output logic    keyed_s9,
    output key_t    key_s9,
    output weight_t weight_s9
);

  // Biased exponents of |x| whose key is from 1 to 16,383 (2^-9 <= |x| < 32). At the top one the
  // key is the leading KEY_W bits of the significand.
  localparam logic [FP32_EXP_W-1:0] KEY_EXP_LOW = FP32_EXP_W'(118);
  localparam logic [FP32_EXP_W-1:0] KEY_EXP_HIGH = FP32_EXP_W'(131);
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned FRACTION_BITS = $clog2(WEIGHT_TABLE_SIZE);
  localparam int unsigned BINADE_W = KEY_W - FRACTION_BITS;

  // SUBTRACT AND SCALE
  logic  difference_valid;
  fp32_t difference;
  logic  product_valid;
  fp32_t product;

  shr_fp32_add u_subtract (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arith_load),
      .in_a     (logit),
      .in_b     (max_negated),
      .out_valid(difference_valid),
      .out_sum  (difference)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  shr_fp32_mul u_scale (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (difference_valid),
      .in_a            (difference),
      .in_b            (scale_s3),
      .out_valid       (product_valid),
      .out_product     (product),
      .out_product_bf16()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  fp32_t x_s7;

  always_ff @(posedge clk) begin
    if (product_valid) x_s7 <= product;
  end

  // KEY
  // A zero x, or a negative one above -32, is keyed. The multiplier has flushed subnormals, so
  // an exponent field of 0 is a zero. A positive x only comes from a logit above m, whose beat
  // is flagged as changed, so it gets no key. NaN and -inf fail the exponent range.
  logic [FP32_EXP_W-1:0] exponent_s7;
  logic keyed_next_s7;
  logic [SHIFT_W-1:0] shift_s7;
  key_t key_next_s7;
  logic keyed_s8;
  key_t key_s8;

  always_comb begin
    exponent_s7 = x_s7[FP32_FRAC_W+:FP32_EXP_W];
    keyed_next_s7 = lane_valid_s7 &&
        (exponent_s7 == '0 || (x_s7[31] && exponent_s7 <= KEY_EXP_HIGH));
    shift_s7 = SHIFT_W'(KEY_EXP_HIGH - exponent_s7);
    if (!keyed_next_s7 || exponent_s7 < KEY_EXP_LOW) key_next_s7 = '0;
    else key_next_s7 = key_t'({1'b1, x_s7[FP32_FRAC_W-1-:KEY_W-1]} >> shift_s7);
  end

  always_ff @(posedge clk) begin
    if (key_load_s7) begin
      keyed_s8 <= keyed_next_s7;
      key_s8   <= key_next_s7;
    end
  end

  // WEIGHT
  logic [BINADE_W-1:0] binade_s8;
  logic [FRACTION_BITS-1:0] fraction_s8;
  weight_t weight_next_s8;

  always_comb begin
    {binade_s8, fraction_s8} = key_s8;
    weight_next_s8 = keyed_s8 ? WEIGHT_TABLE[fraction_s8] >> binade_s8 : '0;
  end

  always_ff @(posedge clk) begin
    if (weight_load_s8) begin
      keyed_s9  <= keyed_s8;
      key_s9    <= key_s8;
      weight_s9 <= weight_next_s8;
    end
  end

  // The key keeps the top KEY_W bits of the significand only.
  logic unused_fraction;
  assign unused_fraction = ^x_s7[FP32_FRAC_W-KEY_W:0];

endmodule
