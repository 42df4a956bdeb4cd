// Frame address at full width and the check of the frame's last byte against 2^40.
module shr_kvq_reader_frame
  import shr_kvq_pkg::*;
#(
    parameter int unsigned HIGH_SHIFT = 13,  // frame bytes = 2^HIGH_SHIFT + 2^LOW_SHIFT
    parameter int unsigned LOW_SHIFT = 9,
    parameter int unsigned LAST_BYTE = SRC_LAST_BYTE
) (
    input logic clk,
    input logic rst_n,

    input logic         in_valid,
    input logic  [31:0] in_frame,
    input addr_t        in_pool,

    output addr_t out_base,
    output logic  out_fault  // the frame's last byte lies at or past 2^40
);

  localparam int unsigned PRODUCT_W = 32 + HIGH_SHIFT + 1;
  localparam int unsigned SUM_W = PRODUCT_W + 1;

  logic valid_s1;
  logic valid_s2;
  logic [PRODUCT_W-1:0] product_s1;
  addr_t pool_s1;
  addr_t base_s2;
  logic [SUM_W-ADDR_W-1:0] last_high_s2;  // bits of the last byte's address at and above 2^40
  addr_t base_s3;
  logic fault_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      valid_s2 <= valid_s1;
    end
  end

  // PRODUCT
  always_ff @(posedge clk) begin
    if (in_valid) begin
      product_s1 <= (PRODUCT_W'(in_frame) << HIGH_SHIFT) + (PRODUCT_W'(in_frame) << LOW_SHIFT);
      pool_s1 <= in_pool;
    end
  end

  // BASE AND LAST BYTE
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      base_s2 <= pool_s1 + product_s1[ADDR_W-1:0];
      last_high_s2 <= (SUM_W - ADDR_W)'((SUM_W'(pool_s1) + SUM_W'(product_s1) + SUM_W'(LAST_BYTE)) >> ADDR_W);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      base_s3  <= base_s2;
      fault_s3 <= |last_high_s2;
    end
  end

  assign out_base  = base_s3;
  assign out_fault = fault_s3;

endmodule
