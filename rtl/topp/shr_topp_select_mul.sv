// Multiply-add for the target and the draw, a * b + addend, in four stages.
module shr_topp_select_mul #(
    parameter  int unsigned A_W       = 50,
    parameter  int unsigned B_W       = 32,
    parameter  int unsigned ADDEND_W  = 16,
    parameter  int unsigned TAG_W     = 3,
    localparam int unsigned PRODUCT_W = A_W + B_W
) (
    input logic clk,
    input logic rst_n,

    input logic                in_valid,
    input logic [     A_W-1:0] in_a,
    input logic [     B_W-1:0] in_b,
    input logic [ADDEND_W-1:0] in_addend,  // a * b + addend must stay below 2^PRODUCT_W
    input logic [   TAG_W-1:0] in_tag,

    output logic                 out_valid,    // four cycles after in_valid
    output logic [PRODUCT_W-1:0] out_product,
    output logic [    TAG_W-1:0] out_tag,
    output logic                 busy
);

  localparam int unsigned A_LOW_W = (A_W + 1) / 2;
  localparam int unsigned A_HIGH_W = A_W - A_LOW_W;
  localparam int unsigned B_LOW_W = B_W / 2;
  localparam int unsigned B_HIGH_W = B_W - B_LOW_W;
  localparam int unsigned PART_W = A_LOW_W + B_HIGH_W;
  localparam int unsigned LOW_SUM_W = A_LOW_W + B_W + 1;
  localparam int unsigned HIGH_SUM_W = A_HIGH_W + B_W;

  // OPERAND FLOPS
  logic valid_s0;
  logic [A_W-1:0] a_s0;
  logic [B_W-1:0] b_s0;
  logic [ADDEND_W-1:0] addend_s0;
  logic [TAG_W-1:0] tag_s0;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      a_s0 <= in_a;
      b_s0 <= in_b;
      addend_s0 <= in_addend;
      tag_s0 <= in_tag;
    end
  end

  // STAGE 1: PARTIAL PRODUCTS
  // Each part is at most 25 x 16 bits, which is what fits a cycle with its carry chain.
  logic valid_s1;
  logic [PART_W-1:0] part_low_low_s1;
  logic [PART_W-1:0] part_low_high_s1;
  logic [PART_W-1:0] part_high_low_s1;
  logic [PART_W-1:0] part_high_high_s1;
  logic [ADDEND_W-1:0] addend_s1;
  logic [TAG_W-1:0] tag_s1;
  logic [PART_W-1:0] a_low_s0;
  logic [PART_W-1:0] a_high_s0;
  logic [PART_W-1:0] b_low_s0;
  logic [PART_W-1:0] b_high_s0;

  assign a_low_s0  = PART_W'(a_s0[A_LOW_W-1:0]);
  assign a_high_s0 = PART_W'(a_s0[A_W-1:A_LOW_W]);
  assign b_low_s0  = PART_W'(b_s0[B_LOW_W-1:0]);
  assign b_high_s0 = PART_W'(b_s0[B_W-1:B_LOW_W]);

  always_ff @(posedge clk) begin
    if (valid_s0) begin
      part_low_low_s1 <= a_low_s0 * b_low_s0;
      part_low_high_s1 <= a_low_s0 * b_high_s0;
      part_high_low_s1 <= a_high_s0 * b_low_s0;
      part_high_high_s1 <= a_high_s0 * b_high_s0;
      addend_s1 <= addend_s0;
      tag_s1 <= tag_s0;
    end
  end

  // STAGE 2: SUMS OVER EACH HALF OF A
  logic valid_s2;
  logic [LOW_SUM_W-1:0] low_sum_s2;
  logic [HIGH_SUM_W-1:0] high_sum_s2;
  logic [TAG_W-1:0] tag_s2;

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      low_sum_s2 <= LOW_SUM_W'(part_low_low_s1) + (LOW_SUM_W'(part_low_high_s1) << B_LOW_W) +
          LOW_SUM_W'(addend_s1);
      high_sum_s2 <= HIGH_SUM_W'(part_high_low_s1) + (HIGH_SUM_W'(part_high_high_s1) << B_LOW_W);
      tag_s2 <= tag_s1;
    end
  end

  // STAGE 3: PRODUCT
  // The low A_LOW_W bits come straight from the low sum, so the carry chain is HIGH_SUM_W long.
  logic valid_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      out_product <= PRODUCT_W'(low_sum_s2) + (PRODUCT_W'(high_sum_s2) << A_LOW_W);
      out_tag <= tag_s2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s0 <= in_valid;
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  assign out_valid = valid_s3;
  assign busy = valid_s0 || valid_s1 || valid_s2 || valid_s3;

endmodule
