// Three-stage FP32 multiplier with FP32 and BF16 results, each rounded once from the exact product.
module shr_fp32_mul
  import shr_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,     // operands load only with this
    input  fp32_t in_a,
    input  fp32_t in_b,
    output logic  out_valid,    // three cycles after in_valid
    output fp32_t out_product,
    output bf16_t out_product_bf16
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned BF16_FRAC_W = 7;
  localparam int unsigned SIG_W = FRAC_W + 1;
  localparam int unsigned HALF_W = SIG_W / 2;
  localparam int unsigned PARTIAL_W = SIG_W + HALF_W;
  localparam int unsigned PRODUCT_W = 2 * SIG_W;
  localparam int unsigned NORM_EXP_W = EXP_W + 2;
  localparam int unsigned BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // Rounding position of each result in the normalized product
  localparam int unsigned FP32_GUARD = PRODUCT_W - 2 - FRAC_W;
  localparam int unsigned BF16_GUARD = PRODUCT_W - 2 - BF16_FRAC_W;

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

  // STAGE 1: CLASSIFY AND PARTIAL PRODUCTS
  // The 24 x 24 product is split on the second operand's halves to keep each stage short.
  logic a_zero_s0;
  logic b_zero_s0;
  logic a_inf_s0;
  logic b_inf_s0;
  logic a_nan_s0;
  logic b_nan_s0;
  logic [SIG_W-1:0] a_sig_s0;
  logic [SIG_W-1:0] b_sig_s0;
  logic [PARTIAL_W-1:0] high_partial_s0;
  logic [PARTIAL_W-1:0] low_partial_s0;
  logic signed [NORM_EXP_W-1:0] exp_sum_s0;

  always_comb begin
    a_zero_s0 = a_s0[30:23] == '0;
    b_zero_s0 = b_s0[30:23] == '0;
    a_inf_s0 = a_s0[30:23] == EXP_MAX && a_s0[22:0] == '0;
    b_inf_s0 = b_s0[30:23] == EXP_MAX && b_s0[22:0] == '0;
    a_nan_s0 = a_s0[30:23] == EXP_MAX && a_s0[22:0] != '0;
    b_nan_s0 = b_s0[30:23] == EXP_MAX && b_s0[22:0] != '0;
    a_sig_s0 = {1'b1, a_s0[22:0]};
    b_sig_s0 = {1'b1, b_s0[22:0]};
    high_partial_s0 = a_sig_s0 * b_sig_s0[SIG_W-1:HALF_W];
    low_partial_s0 = a_sig_s0 * b_sig_s0[HALF_W-1:0];
    exp_sum_s0 = $signed({2'b00, a_s0[30:23]}) + $signed({2'b00, b_s0[30:23]}) -
        $signed(NORM_EXP_W'(BIAS));
  end

  // STAGE 1 FLOPS
  logic valid_s1;
  logic [PARTIAL_W-1:0] high_partial_s1;
  logic [PARTIAL_W-1:0] low_partial_s1;
  logic signed [NORM_EXP_W-1:0] exp_sum_s1;
  logic sign_s1;
  logic zero_s1;
  logic inf_s1;
  logic nan_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= valid_s0;
  end

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      high_partial_s1 <= high_partial_s0;
      low_partial_s1 <= low_partial_s0;
      exp_sum_s1 <= exp_sum_s0;
      sign_s1 <= a_s0[31] ^ b_s0[31];
      zero_s1 <= a_zero_s0 || b_zero_s0;
      inf_s1 <= a_inf_s0 || b_inf_s0;
      nan_s1 <= a_nan_s0 || b_nan_s0 || (a_inf_s0 && b_zero_s0) || (b_inf_s0 && a_zero_s0);
    end
  end

  // STAGE 2: SUM THE PARTIAL PRODUCTS
  logic [PRODUCT_W-1:0] product_s1;

  always_comb begin
    product_s1 = {high_partial_s1, {HALF_W{1'b0}}} + PRODUCT_W'(low_partial_s1);
  end

  // STAGE 2 FLOPS
  logic valid_s2;
  logic [PRODUCT_W-1:0] product_s2;
  logic signed [NORM_EXP_W-1:0] exp_sum_s2;
  logic sign_s2;
  logic zero_s2;
  logic inf_s2;
  logic nan_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s2 <= 1'b0;
    else valid_s2 <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      product_s2 <= product_s1;
      exp_sum_s2 <= exp_sum_s1;
      sign_s2 <= sign_s1;
      zero_s2 <= zero_s1;
      inf_s2 <= inf_s1;
      nan_s2 <= nan_s1;
    end
  end

  // STAGE 3: NORMALIZE
  logic [PRODUCT_W-1:0] normal_s2;
  logic signed [NORM_EXP_W-1:0] normal_exp_s2;

  always_comb begin
    normal_s2 = product_s2[PRODUCT_W-1] ? product_s2 : product_s2 << 1;
    normal_exp_s2 = exp_sum_s2 + $signed({{(NORM_EXP_W - 1) {1'b0}}, product_s2[PRODUCT_W-1]});
  end

  // STAGE 3: ROUND BOTH WIDTHS AND PACK
  logic fp32_round_up_s2;
  logic signed [NORM_EXP_W+FRAC_W-1:0] fp32_rounded_s2;
  logic signed [NORM_EXP_W-1:0] fp32_exp_s2;
  logic bf16_round_up_s2;
  logic signed [NORM_EXP_W+BF16_FRAC_W-1:0] bf16_rounded_s2;
  logic signed [NORM_EXP_W-1:0] bf16_exp_s2;

  always_comb begin
    fp32_round_up_s2 = normal_s2[FP32_GUARD] &&
        (normal_s2[FP32_GUARD-1:0] != '0 || normal_s2[FP32_GUARD+1]);
    fp32_rounded_s2 = {normal_exp_s2, normal_s2[PRODUCT_W-2-:FRAC_W]} +
        (NORM_EXP_W + FRAC_W)'(fp32_round_up_s2);
    fp32_exp_s2 = fp32_rounded_s2[NORM_EXP_W+FRAC_W-1:FRAC_W];

    bf16_round_up_s2 = normal_s2[BF16_GUARD] &&
        (normal_s2[BF16_GUARD-1:0] != '0 || normal_s2[BF16_GUARD+1]);
    bf16_rounded_s2 = {normal_exp_s2, normal_s2[PRODUCT_W-2-:BF16_FRAC_W]} +
        (NORM_EXP_W + BF16_FRAC_W)'(bf16_round_up_s2);
    bf16_exp_s2 = bf16_rounded_s2[NORM_EXP_W+BF16_FRAC_W-1:BF16_FRAC_W];

    if (nan_s2) out_product = FP32_QNAN;
    else if (inf_s2) out_product = {sign_s2, EXP_MAX, {FRAC_W{1'b0}}};
    else if (zero_s2 || fp32_exp_s2 <= 0) out_product = {sign_s2, 31'd0};
    else if (fp32_exp_s2 >= $signed({2'b00, EXP_MAX}))
      out_product = {sign_s2, EXP_MAX, {FRAC_W{1'b0}}};
    else out_product = {sign_s2, fp32_rounded_s2[EXP_W+FRAC_W-1:0]};

    if (nan_s2) out_product_bf16 = BF16_QNAN;
    else if (inf_s2) out_product_bf16 = {sign_s2, EXP_MAX, {BF16_FRAC_W{1'b0}}};
    else if (zero_s2 || bf16_exp_s2 <= 0) out_product_bf16 = {sign_s2, 15'd0};
    else if (bf16_exp_s2 >= $signed({2'b00, EXP_MAX}))
      out_product_bf16 = {sign_s2, EXP_MAX, {BF16_FRAC_W{1'b0}}};
    else out_product_bf16 = {sign_s2, bf16_rounded_s2[EXP_W+BF16_FRAC_W-1:0]};
  end

  assign out_valid = valid_s2;

endmodule
