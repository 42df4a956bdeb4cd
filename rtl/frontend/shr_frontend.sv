// Registers, descriptor ring, job table, completions, interrupt and unit clock enables.
module shr_frontend
  import shr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,

    // APB4 SUBORDINATE
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic [APB_ADDR_W-1:0]                apb_paddr,
    input  logic [APB_DATA_W-1:0]                apb_pwdata,
    input  logic [APB_DATA_W/8-1:0]              apb_pstrb,
    input  logic [2:0]                           apb_pprot,
    output logic [APB_DATA_W-1:0]                apb_prdata,
    output logic                                 apb_pready,
    output logic                                 apb_pslverr,
    output logic                                 irq,

    // DESCRIPTOR READS
    output logic                                 fe_axi_rd_valid,
    input  logic                                 axi_fe_rd_ready,
    output rd_req_t                              fe_axi_rd_req,
    input  logic                                 axi_fe_beat_valid,
    output logic                                 fe_axi_beat_ready,
    input  stream_t                              axi_fe_beat,

    // COMPLETION WRITES
    output logic                                 fe_axi_wr_valid,
    input  logic                                 axi_fe_wr_ready,
    output wr_beat_t                             fe_axi_wr,
    input  logic                                 axi_fe_b_valid,
    input  resp_t                                axi_fe_b_resp,

    // AXI ENGINE STATE
    input  err_capture_t                         axi_fe_err,
    output logic                                 fe_axi_err_clear,
    input  logic                                 axi_fe_busy,
    input  logic                                 axi_fe_read_beat,

    // JOBS
    output logic                                 fe_walker_dispatch_valid,
    input  logic                                 walker_fe_dispatch_ready,
    output job_t                                 fe_walker_dispatch_job,
    output job_params_t [JOBS-1:0]               fe_all_job_params,
    input  logic                                 walker_fe_done_valid,
    input  done_t                                walker_fe_done,
    input  logic                                 output_fe_done_valid,
    input  done_t                                output_fe_done,
    input  logic                                 walker_fe_pass1,
    input  logic                                 walker_fe_pass2,

    // CLOCK ENABLES
    output logic [GATED_UNITS-1:0]               fe_top_clock_enable
);

endmodule
