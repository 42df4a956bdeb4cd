// Reciprocal of each head's running sum: table seed and one Newton step.
module shr_output_recip
  import shr_pkg::*;
  import shr_exp2_table_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic  [      2:0] heads,
    input  fp32_t [HEADS-1:0] sums,
    output logic              done,
    output fp32_t [HEADS-1:0] recip
);

  localparam int unsigned HEAD_W = $clog2(HEADS);
  localparam int unsigned EXP_W = 8;
  localparam int unsigned SEED_INDEX_W = $clog2(RECIP_SEED_SIZE);
  localparam logic [EXP_W-1:0] EXP_MAX = '1;
  localparam logic [EXP_W+1:0] SEED_EXP_BASE = 10'd253;
  localparam fp32_t FP32_TWO = 32'h4000_0000;
  localparam fp32_t FP32_POS_INF = 32'h7f80_0000;

  // SEED
  // r0 keeps the sign of l, takes exponent 253 - e and the table's significand. The low
  // fraction bits of l do not take part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fp32_t recip_seed(input fp32_t sum);
    logic signed [EXP_W+1:0] exponent;
    logic [SEED_INDEX_W-1:0] index;
    exponent = $signed(SEED_EXP_BASE) - $signed({2'b00, sum[30:23]});
    index = sum[22:22-SEED_INDEX_W+1];
    if (exponent <= 0) return {sum[31], 31'd0};
    return {sum[31], exponent[EXP_W-1:0], RECIP_SEED[index][RECIP_SEED_W-2:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  fp32_t [HEADS-1:0] seed;

  always_comb begin
    for (int unsigned head = 0; head < HEADS; head++) seed[head] = recip_seed(sums[head]);
  end

  // ISSUE OF l * r0
  logic issuing;
  logic [HEAD_W-1:0] issue_head;
  logic [2:0] finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      issue_head <= '0;
    end else if (start) begin
      issuing <= 1'b1;
      issue_head <= '0;
    end else if (issuing) begin
      issue_head <= issue_head + 1'b1;
      if (3'(issue_head) == heads - 3'd1) issuing <= 1'b0;
    end
  end

  // SHARED MULTIPLIER
  // The Newton operand 2 - l * r0 is registered before it enters the multiplier, because the
  // adder's last stage and the operand select do not fit in one cycle. The first Newton
  // operand comes a multiply and an add after the first issue, by when the last of at most
  // four first products has gone in.
  typedef struct packed {
    logic newton;  // r0 * (2 - l * r0)
    logic [HEAD_W-1:0] head;
  } mul_tag_t;

  logic mul_in_valid;
  fp32_t mul_in_a;
  fp32_t mul_in_b;
  mul_tag_t mul_in_tag;
  logic mul_out_valid;
  fp32_t mul_out_product;
  /* verilator lint_off UNUSEDSIGNAL */
  bf16_t mul_out_product_bf16;  // the reciprocal needs only the FP32 product
  logic mul_tag_valid;  // the multiplier's own out_valid is used
  logic add_tag_valid;  // the adder's own out_valid is used
  logic mul_busy;
  logic add_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  mul_tag_t mul_out_tag;
  logic add_in_valid;
  fp32_t add_in_b;
  logic add_out_valid;
  fp32_t add_out_sum;
  logic [HEAD_W-1:0] add_out_head;
  logic newton_valid_q;
  fp32_t newton_operand_q;
  logic [HEAD_W-1:0] newton_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) newton_valid_q <= 1'b0;
    else newton_valid_q <= add_out_valid;
  end

  always_ff @(posedge clk) begin
    if (add_out_valid) begin
      newton_operand_q <= add_out_sum;
      newton_head_q <= add_out_head;
    end
  end

  always_comb begin
    mul_in_valid = issuing || newton_valid_q;
    if (newton_valid_q) begin
      mul_in_a   = seed[newton_head_q];
      mul_in_b   = newton_operand_q;
      mul_in_tag = '{newton: 1'b1, head: newton_head_q};
    end else begin
      mul_in_a   = sums[issue_head];
      mul_in_b   = seed[issue_head];
      mul_in_tag = '{newton: 1'b0, head: issue_head};
    end
    add_in_valid = mul_out_valid && !mul_out_tag.newton;
    add_in_b = {~mul_out_product[31], mul_out_product[30:0]};
  end

  shr_fp32_mul u_mul (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (mul_in_valid),
      .in_a            (mul_in_a),
      .in_b            (mul_in_b),
      .out_valid       (mul_out_valid),
      .out_product     (mul_out_product),
      .out_product_bf16(mul_out_product_bf16)
  );

  shr_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .in_a     (FP32_TWO),
      .in_b     (add_in_b),
      .out_valid(add_out_valid),
      .out_sum  (add_out_sum)
  );

  // TAGS BESIDE THE ARITHMETIC
  shr_delay_line #(
      .WIDTH ($bits(mul_tag_t)),
      .STAGES(shr_fp_pkg::FP32_MUL_LATENCY)
  ) u_mul_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mul_in_valid),
      .in_data  (mul_in_tag),
      .out_valid(mul_tag_valid),
      .out_data (mul_out_tag),
      .busy     (mul_busy)
  );

  shr_delay_line #(
      .WIDTH (HEAD_W),
      .STAGES(shr_fp_pkg::FP32_ADD_LATENCY)
  ) u_add_tag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (add_in_valid),
      .in_data  (mul_out_tag.head),
      .out_valid(add_tag_valid),
      .out_data (add_out_head),
      .busy     (add_busy)
  );

  // RESULTS
  // Zero, infinite and NaN sums bypass the Newton step.
  always_ff @(posedge clk) begin
    if (mul_out_valid && mul_out_tag.newton) begin
      if (sums[mul_out_tag.head][30:23] == '0) recip[mul_out_tag.head] <= FP32_POS_INF;
      else if (sums[mul_out_tag.head][30:0] == {EXP_MAX, 23'd0}) recip[mul_out_tag.head] <= '0;
      else if (sums[mul_out_tag.head][30:23] == EXP_MAX) recip[mul_out_tag.head] <= FP32_QNAN;
      else recip[mul_out_tag.head] <= mul_out_product;
    end
  end

  // done follows the edge that writes the last reciprocal.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finished <= '0;
      done <= 1'b0;
    end else begin
      done <= mul_out_valid && mul_out_tag.newton && finished == heads - 3'd1;
      if (start) finished <= '0;
      else if (mul_out_valid && mul_out_tag.newton) finished <= finished + 1'b1;
    end
  end

endmodule
