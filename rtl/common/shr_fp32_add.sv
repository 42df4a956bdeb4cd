// Two-stage FP32 adder, round to nearest even, subnormals flushed to zero.
module shr_fp32_add
  import shr_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,   // operands load only with this
    input  fp32_t in_a,
    input  fp32_t in_b,
    output logic  out_valid,  // two cycles after in_valid
    output fp32_t out_sum
);

endmodule
