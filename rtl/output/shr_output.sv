// Output unit: accumulators, per-page rescale, reciprocal, BF16 rounding and write-back.
module shr_output
  import shr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  job_params_t [JOBS-1:0] fe_all_job_params,

    input  logic                   mul_output_product_valid,
    output logic                   output_mul_product_ready,
    input  product_t               mul_output_product,

    input  logic                   softmax_output_sums_valid,
    output logic                   output_softmax_sums_ready,
    input  sums_t                  softmax_output_sums,

    output logic                   output_axi_wr_valid,
    input  logic                   axi_output_wr_ready,
    output wr_beat_t               output_axi_wr,
    input  logic                   axi_output_b_valid,
    input  resp_t                  axi_output_b_resp,

    output logic                   output_fe_done_valid,
    output done_t                  output_fe_done
);

endmodule
