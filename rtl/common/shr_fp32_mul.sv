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

endmodule
