// Softmax unit: scale and mask, running maximum, exp2, running sums and page probabilities.
module shr_softmax
  import shr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  job_params_t [JOBS-1:0] fe_all_job_params,

    input  logic                   mul_softmax_logit_valid,
    output logic                   softmax_mul_logit_ready,
    input  logit_t                 mul_softmax_logit,

    output logic                   softmax_mul_prob_valid,
    input  logic                   mul_softmax_prob_ready,
    output prob_page_t             softmax_mul_prob,

    output logic                   softmax_output_sums_valid,
    input  logic                   output_softmax_sums_ready,
    output sums_t                  softmax_output_sums
);

endmodule
