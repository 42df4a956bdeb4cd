// Top-k selector: pipelined min-heap, page bitmap and the scan in page order.
module shr_topk
  import shr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  job_params_t [JOBS-1:0] fe_all_job_params,

    input  logic                   mul_topk_score_valid,
    output logic                   topk_mul_score_ready,
    input  score_t                 mul_topk_score,

    output logic                   topk_walker_scan_valid,
    input  logic                   walker_topk_scan_ready,
    output scan_t                  topk_walker_scan
);

endmodule
