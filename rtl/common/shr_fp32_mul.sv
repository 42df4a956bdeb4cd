// Three-stage FP32 multiplier with FP32 and BF16 results, each rounded once from the exact product.
module shr_fp32_mul
  import shr_pkg::*;
  import shr_fp_pkg::*;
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
  localparam int unsigned TREE_LEVELS = 7;  // 3:2 levels from 24 rows to two
  localparam int unsigned PRODUCT_W = 2 * SIG_W;
  localparam int unsigned LOW_W = 22;  // product bits that stage 1 adds
  localparam int unsigned HIGH_W = PRODUCT_W - LOW_W;
  localparam int unsigned NORM_EXP_W = EXP_W + 2;
  localparam int unsigned BIAS = 127;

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

  // STAGE 1: CLASSIFY, REDUCE AND ADD THE LOW BITS
  // The 24 rows are reduced by hand to a sum and a carry row. The carry-propagate add is
  // split between stage 1 (low 22 bits) and stage 2, because neither stage fits it whole.
  logic a_zero_s0;
  logic b_zero_s0;
  logic a_inf_s0;
  logic b_inf_s0;
  logic a_nan_s0;
  logic b_nan_s0;
  logic [SIG_W-1:0] a_sig_s0;
  logic [SIG_W-1:0] b_sig_s0;
  logic [PRODUCT_W-1:0] product_sum_s0;
  logic [PRODUCT_W-1:0] product_carry_s0;
  logic signed [NORM_EXP_W-1:0] exp_sum_s0;
  logic signed [NORM_EXP_W-1:0] exp_sum_next_s0;

  always_comb begin
    a_zero_s0 = fp32_is_zero(a_s0);
    b_zero_s0 = fp32_is_zero(b_s0);
    a_inf_s0 = fp32_is_inf(a_s0);
    b_inf_s0 = fp32_is_inf(b_s0);
    a_nan_s0 = fp32_is_nan(a_s0);
    b_nan_s0 = fp32_is_nan(b_s0);
    a_sig_s0 = {1'b1, a_s0[22:0]};
    b_sig_s0 = {1'b1, b_s0[22:0]};
    exp_sum_s0 = $signed({2'b00, a_s0[30:23]}) + $signed({2'b00, b_s0[30:23]}) -
        $signed(NORM_EXP_W'(BIAS));
    exp_sum_next_s0 = exp_sum_s0 + NORM_EXP_W'(1);
  end

  // Carry-save tree
  // Carries out of bit 47 are dropped, which is exact because the product fits 48 bits.
  always_comb begin
    logic [SIG_W-1:0][PRODUCT_W-1:0] rows;
    logic [SIG_W-1:0][PRODUCT_W-1:0] next_rows;
    int count;

    for (int row = 0; row < SIG_W; row++) begin
      rows[row] = b_sig_s0[row] ? PRODUCT_W'(a_sig_s0) << row : '0;
    end

    count = SIG_W;
    for (int level = 0; level < TREE_LEVELS; level++) begin
      next_rows = '0;
      for (int group = 0; group < SIG_W / 3; group++) begin
        if (group < count / 3) begin
          next_rows[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
          next_rows[2*group+1] = ((rows[3*group] & rows[3*group+1]) |
                                  (rows[3*group] & rows[3*group+2]) |
                                  (rows[3*group+1] & rows[3*group+2])) << 1;
        end
      end
      for (int row = 0; row < 2; row++) begin
        if (row < count % 3) next_rows[count/3*2+row] = rows[count/3*3+row];
      end
      count = count / 3 * 2 + count % 3;
      rows  = next_rows;
    end

    product_sum_s0   = rows[0];
    product_carry_s0 = rows[1];
  end

  logic [LOW_W-1:0] low_product_s0;
  logic low_carry_s0;

  assign {low_carry_s0, low_product_s0} = (LOW_W + 1)'(product_sum_s0[LOW_W-1:0]) +
      (LOW_W + 1)'(product_carry_s0[LOW_W-1:0]);

  // STAGE 1 FLOPS
  logic valid_s1;
  logic [HIGH_W-1:0] high_sum_s1;
  logic [HIGH_W-1:0] high_carry_s1;
  logic [LOW_W-1:0] low_product_s1;
  logic low_carry_s1;
  logic signed [NORM_EXP_W-1:0] exp_sum_s1;
  logic signed [NORM_EXP_W-1:0] exp_sum_next_s1;  // for a product of 2.0 or more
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
      high_sum_s1 <= product_sum_s0[PRODUCT_W-1:LOW_W];
      high_carry_s1 <= product_carry_s0[PRODUCT_W-1:LOW_W];
      low_product_s1 <= low_product_s0;
      low_carry_s1 <= low_carry_s0;
      exp_sum_s1 <= exp_sum_s0;
      exp_sum_next_s1 <= exp_sum_next_s0;
      sign_s1 <= a_s0[31] ^ b_s0[31];
      zero_s1 <= a_zero_s0 || b_zero_s0;
      inf_s1 <= a_inf_s0 || b_inf_s0;
      nan_s1 <= a_nan_s0 || b_nan_s0 || (a_inf_s0 && b_zero_s0) || (b_inf_s0 && a_zero_s0);
    end
  end

  // STAGE 2: HIGH ADD AND NORMALIZE
  // Only the bits from the FP32 guard bit up are kept, with a sticky bit for each width.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [HIGH_W:0] high_product_s1;  // bit 0 is always zero
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRODUCT_W-1:0] product_s1;
  logic [PRODUCT_W-2:0] normal_s1;  // the leading one is dropped
  logic signed [NORM_EXP_W-1:0] normal_exp_s1;

  // The low carry enters as an extra bit on both operands so the add has two inputs. The
  // exponent is only selected after the add, because its increment was formed in stage 1.
  always_comb begin
    high_product_s1 = {high_sum_s1, low_carry_s1} + {high_carry_s1, low_carry_s1};
    product_s1 = {high_product_s1[HIGH_W:1], low_product_s1};
    normal_s1 = product_s1[PRODUCT_W-1] ? product_s1[PRODUCT_W-2:0] :
        {product_s1[PRODUCT_W-3:0], 1'b0};
    normal_exp_s1 = product_s1[PRODUCT_W-1] ? exp_sum_next_s1 : exp_sum_s1;
  end

  // STAGE 2 FLOPS
  logic valid_s2;
  logic [PRODUCT_W-2:FP32_GUARD] normal_s2;
  logic fp32_sticky_s2;
  logic bf16_sticky_s2;
  logic signed [NORM_EXP_W-1:0] normal_exp_s2;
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
      normal_s2 <= normal_s1[PRODUCT_W-2:FP32_GUARD];
      fp32_sticky_s2 <= normal_s1[FP32_GUARD-1:0] != '0;
      bf16_sticky_s2 <= normal_s1[BF16_GUARD-1:0] != '0;
      normal_exp_s2 <= normal_exp_s1;
      sign_s2 <= sign_s1;
      zero_s2 <= zero_s1;
      inf_s2 <= inf_s1;
      nan_s2 <= nan_s1;
    end
  end

  // STAGE 3: ROUND BOTH WIDTHS AND PACK
  logic fp32_round_up_s2;
  logic signed [NORM_EXP_W+FRAC_W-1:0] fp32_rounded_s2;
  logic signed [NORM_EXP_W-1:0] fp32_exp_s2;
  logic bf16_round_up_s2;
  logic signed [NORM_EXP_W+BF16_FRAC_W-1:0] bf16_rounded_s2;
  logic signed [NORM_EXP_W-1:0] bf16_exp_s2;

  always_comb begin
    fp32_round_up_s2 = normal_s2[FP32_GUARD] && (fp32_sticky_s2 || normal_s2[FP32_GUARD+1]);
    fp32_rounded_s2 = {normal_exp_s2, normal_s2[PRODUCT_W-2-:FRAC_W]} +
        (NORM_EXP_W + FRAC_W)'(fp32_round_up_s2);
    fp32_exp_s2 = fp32_rounded_s2[NORM_EXP_W+FRAC_W-1:FRAC_W];

    bf16_round_up_s2 = normal_s2[BF16_GUARD] && (bf16_sticky_s2 || normal_s2[BF16_GUARD+1]);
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
