// Page walker: issue order of every read of a job, forced pages and the append read-modify-write.
module shr_walker
  import shr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,

    // JOBS
    input  logic                   fe_walker_dispatch_valid,
    output logic                   walker_fe_dispatch_ready,
    input  job_t                   fe_walker_dispatch_job,
    input  job_params_t [JOBS-1:0] fe_all_job_params,
    output logic                   walker_fe_done_valid,
    output done_t                  walker_fe_done,
    output logic                   walker_fe_pass1,
    output logic                   walker_fe_pass2,

    // READ REQUESTS
    output logic                   walker_axi_rd_valid,
    input  logic                   axi_walker_rd_ready,
    output rd_req_t                walker_axi_rd_req,
    input  logic                   axi_walker_rd_error_valid,
    input  job_t                   axi_walker_rd_error_job,

    // BLOCK-TABLE AND APPEND BEATS
    input  logic                   axi_walker_beat_valid,
    output logic                   walker_axi_beat_ready,
    input  stream_t                axi_walker_beat,

    // SELECTED PAGES
    input  logic                   topk_walker_scan_valid,
    output logic                   walker_topk_scan_ready,
    input  scan_t                  topk_walker_scan,

    // SUMMARY WRITES
    output logic                   walker_axi_summary_wr_valid,
    input  logic                   axi_walker_summary_wr_ready,
    output wr_beat_t               walker_axi_summary_wr,
    input  logic                   axi_walker_summary_b_valid,
    input  resp_t                  axi_walker_summary_b_resp,

    // PAGE-LIST WRITES
    output logic                   walker_axi_list_wr_valid,
    input  logic                   axi_walker_list_wr_ready,
    output wr_beat_t               walker_axi_list_wr,
    input  logic                   axi_walker_list_b_valid,
    input  resp_t                  axi_walker_list_b_resp
);

endmodule
