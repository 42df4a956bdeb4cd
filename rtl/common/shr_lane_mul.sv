// Two-stage lane multiplier: BF16 stream operand times an FP32 (or BF16) coefficient, rounded once.
module shr_lane_mul
  import shr_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,     // operands load only with this
    input  bf16_t in_stream,
    input  fp32_t in_coeff,     // a BF16 coefficient is given as {bf16, 16'h0}
    output logic  out_valid,    // two cycles after in_valid
    output fp32_t out_product
);

endmodule
