// Shared multiply array: query registers, 128 lanes, adder trees and reductions.
module shr_mul_array
  import shr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  job_params_t [JOBS-1:0] fe_all_job_params,

    // QUERY, SUMMARY, K, V AND END MARKERS
    input  logic                   axi_mul_beat_valid,
    output logic                   mul_axi_beat_ready,
    input  stream_t                axi_mul_beat,

    // PASS-1 SCORES
    output logic                   mul_topk_score_valid,
    input  logic                   topk_mul_score_ready,
    output score_t                 mul_topk_score,

    // LOGITS
    output logic                   mul_softmax_logit_valid,
    input  logic                   softmax_mul_logit_ready,
    output logit_t                 mul_softmax_logit,

    // PROBABILITIES
    input  logic                   softmax_mul_prob_valid,
    output logic                   mul_softmax_prob_ready,
    input  prob_page_t             softmax_mul_prob,

    // PV PRODUCTS
    output logic                   mul_output_product_valid,
    input  logic                   output_mul_product_ready,
    output product_t               mul_output_product
);

endmodule
