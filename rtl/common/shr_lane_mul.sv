// Lane multiplier: BF16 stream operand times an FP32 (or BF16) coefficient, rounded once.
module shr_lane_mul
  import shr_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,    // operands load only with this
    input  bf16_t in_stream,
    input  fp32_t in_coeff,    // a BF16 coefficient is given as {bf16, 16'h0}
    output logic  out_valid,   // four cycles after in_valid
    output fp32_t out_product
);

  localparam int unsigned EXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned STREAM_SIG_W = 8;
  localparam int unsigned COEFF_SIG_W = FRAC_W + 1;
  localparam int unsigned PRODUCT_W = STREAM_SIG_W + COEFF_SIG_W;
  localparam int unsigned NORM_EXP_W = EXP_W + 2;
  localparam int unsigned BIAS = 127;
  localparam logic [EXP_W-1:0] EXP_MAX = '1;

  // OPERAND FLOPS
  logic  valid_s0;
  bf16_t stream_s0;
  fp32_t coeff_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s0 <= 1'b0;
    else valid_s0 <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stream_s0 <= in_stream;
      coeff_s0  <= in_coeff;
    end
  end

  // STAGE 1: CLASSIFY AND MULTIPLY IN TWO PARTS
  // The coefficient significand is split at bit 12 and each part is multiplied alone. A
  // whole 8 x 24 product and its carry chain did not fit in the cycle. Stage 2 adds the
  // parts over the top 20 bits, so the low product bits and the rounding decision for
  // both alignments come straight from a flop. The exponent for each outcome of the
  // normalize and the rounding carry is formed here with its range checks.
  localparam int unsigned LOW_W = 12;  // coefficient bits of the low part
  localparam int unsigned HIGH_W = COEFF_SIG_W - LOW_W;
  localparam int unsigned PART_LOW_W = STREAM_SIG_W + LOW_W;
  localparam int unsigned PART_HIGH_W = STREAM_SIG_W + HIGH_W;
  localparam int unsigned EXP_STEPS = 3;  // the leading bit and the carry add at most two

  logic stream_zero_s0;
  logic coeff_zero_s0;
  logic stream_inf_s0;
  logic coeff_inf_s0;
  logic stream_nan_s0;
  logic coeff_nan_s0;
  logic [STREAM_SIG_W-1:0] stream_sig_s0;
  logic [COEFF_SIG_W-1:0] coeff_sig_s0;
  logic [PART_LOW_W-1:0] part_low_s0;
  logic [PART_HIGH_W-1:0] part_high_s0;
  logic signed [NORM_EXP_W-1:0] exp_sum_s0;
  logic signed [EXP_STEPS-1:0][NORM_EXP_W-1:0] exp_step_s0;

  always_comb begin
    stream_zero_s0 = stream_s0[14:7] == '0;
    coeff_zero_s0 = coeff_s0[30:23] == '0;
    stream_inf_s0 = stream_s0[14:7] == EXP_MAX && stream_s0[6:0] == '0;
    coeff_inf_s0 = coeff_s0[30:23] == EXP_MAX && coeff_s0[22:0] == '0;
    stream_nan_s0 = stream_s0[14:7] == EXP_MAX && stream_s0[6:0] != '0;
    coeff_nan_s0 = coeff_s0[30:23] == EXP_MAX && coeff_s0[22:0] != '0;
    stream_sig_s0 = {1'b1, stream_s0[6:0]};
    coeff_sig_s0 = {1'b1, coeff_s0[22:0]};
    part_low_s0 = stream_sig_s0 * coeff_sig_s0[LOW_W-1:0];
    part_high_s0 = stream_sig_s0 * coeff_sig_s0[COEFF_SIG_W-1:LOW_W];
    exp_sum_s0 = $signed({2'b00, stream_s0[14:7]}) + $signed({2'b00, coeff_s0[30:23]}) -
        $signed(NORM_EXP_W'(BIAS));
    for (int unsigned step = 0; step < EXP_STEPS; step++) begin
      exp_step_s0[step] = exp_sum_s0 + NORM_EXP_W'(step);
    end
  end

  // STAGE 1 FLOPS
  logic valid_s1;
  logic [PART_LOW_W-1:0] part_low_s1;
  logic [PART_HIGH_W-1:0] part_high_s1;
  logic [EXP_STEPS-1:0][EXP_W-1:0] exp_step_s1;
  logic [EXP_STEPS-1:0] exp_low_s1;
  logic [EXP_STEPS-1:0] exp_high_s1;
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
      part_low_s1  <= part_low_s0;
      part_high_s1 <= part_high_s0;
      for (int unsigned step = 0; step < EXP_STEPS; step++) begin
        exp_step_s1[step] <= exp_step_s0[step][EXP_W-1:0];
        exp_low_s1[step]  <= ($signed(exp_step_s0[step]) <= 0);
        exp_high_s1[step] <= ($signed(exp_step_s0[step]) >= $signed({2'b00, EXP_MAX}));
      end
      sign_s1 <= stream_s0[15] ^ coeff_s0[31];
      zero_s1 <= stream_zero_s0 || coeff_zero_s0;
      inf_s1 <= stream_inf_s0 || coeff_inf_s0;
      nan_s1 <= stream_nan_s0 || coeff_nan_s0 ||
          (stream_inf_s0 && coeff_zero_s0) || (coeff_inf_s0 && stream_zero_s0);
    end
  end

  // STAGE 2: ADD THE PARTS, NORMALIZE AND DECIDE THE ROUNDING
  // The parts overlap in the top 20 product bits only, and their sum cannot carry out
  // because the whole product fits 32 bits.
  logic [PRODUCT_W-LOW_W-1:0] product_top_s1;
  logic [PRODUCT_W-1:0] product_s1;
  logic leading_s1;  // product of 2.0 or more
  logic round_up_high_s1;  // rounding of a product of 2.0 or more
  logic round_up_low_s1;  // rounding of a product shifted left once
  logic [FRAC_W-1:0] normal_frac_s1;
  logic round_up_s1;

  always_comb begin
    product_top_s1 = part_high_s1 + (PRODUCT_W - LOW_W)'(part_low_s1[PART_LOW_W-1:LOW_W]);
    product_s1 = {product_top_s1, part_low_s1[LOW_W-1:0]};
    leading_s1 = product_s1[PRODUCT_W-1];
    round_up_high_s1 = product_s1[STREAM_SIG_W-1] &&
        (product_s1[STREAM_SIG_W-2:0] != '0 || product_s1[STREAM_SIG_W]);
    round_up_low_s1 = product_s1[STREAM_SIG_W-2] &&
        (product_s1[STREAM_SIG_W-3:0] != '0 || product_s1[STREAM_SIG_W-1]);
    if (leading_s1) begin
      normal_frac_s1 = product_s1[PRODUCT_W-2-:FRAC_W];
      round_up_s1 = round_up_high_s1;
    end else begin
      normal_frac_s1 = product_s1[PRODUCT_W-3-:FRAC_W];
      round_up_s1 = round_up_low_s1;
    end
  end

  // STAGE 2 FLOPS
  logic valid_s2;
  logic [FRAC_W-1:0] frac_s2;
  logic round_up_s2;
  logic [EXP_W-1:0] exp_s2;
  logic exp_low_s2;
  logic exp_high_s2;
  logic [EXP_W-1:0] carry_exp_s2;
  logic carry_exp_low_s2;
  logic carry_exp_high_s2;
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
      frac_s2 <= normal_frac_s1;
      round_up_s2 <= round_up_s1;
      exp_s2 <= exp_step_s1[{1'b0, leading_s1}];
      exp_low_s2 <= exp_low_s1[{1'b0, leading_s1}];
      exp_high_s2 <= exp_high_s1[{1'b0, leading_s1}];
      carry_exp_s2 <= exp_step_s1[2'(leading_s1)+2'd1];
      carry_exp_low_s2 <= exp_low_s1[2'(leading_s1)+2'd1];
      carry_exp_high_s2 <= exp_high_s1[2'(leading_s1)+2'd1];
      sign_s2 <= sign_s1;
      zero_s2 <= zero_s1;
      inf_s2 <= inf_s1;
      nan_s2 <= nan_s1;
    end
  end

  // STAGE 3: ROUND AND PACK
  logic [FRAC_W:0] rounded_s2;  // with the carry out
  logic exp_low_final_s2;
  logic exp_high_final_s2;
  logic [EXP_W-1:0] exp_final_s2;
  fp32_t packed_s2;

  always_comb begin
    rounded_s2 = {1'b0, frac_s2} + (FRAC_W + 1)'(round_up_s2);
    if (rounded_s2[FRAC_W]) begin
      exp_final_s2 = carry_exp_s2;
      exp_low_final_s2 = carry_exp_low_s2;
      exp_high_final_s2 = carry_exp_high_s2;
    end else begin
      exp_final_s2 = exp_s2;
      exp_low_final_s2 = exp_low_s2;
      exp_high_final_s2 = exp_high_s2;
    end
    if (nan_s2) packed_s2 = FP32_QNAN;
    else if (inf_s2) packed_s2 = {sign_s2, EXP_MAX, {FRAC_W{1'b0}}};
    else if (zero_s2 || exp_low_final_s2) packed_s2 = {sign_s2, 31'd0};
    else if (exp_high_final_s2) packed_s2 = {sign_s2, EXP_MAX, {FRAC_W{1'b0}}};
    else packed_s2 = {sign_s2, exp_final_s2, rounded_s2[FRAC_W-1:0]};
  end

  // OUTPUT FLOPS
  // The product leaves from a flop, because the multiply array compares lane products before
  // its own register and the rounder and that compare do not fit in one cycle.
  logic  valid_s3;
  fp32_t product_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= valid_s2;
  end

  always_ff @(posedge clk) begin
    if (valid_s2) product_s3 <= packed_s2;
  end

  assign out_valid   = valid_s3;
  assign out_product = product_s3;

endmodule
