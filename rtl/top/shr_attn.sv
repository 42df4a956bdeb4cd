// Sparse decode-attention engine: seven units on one clock, one AXI4 manager and one APB4 subordinate.
module shr_attn
  import shr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 MANAGER
    output logic  [  ID_W-1:0] m_axi_awid,
    output addr_t              m_axi_awaddr,
    output logic  [       7:0] m_axi_awlen,
    output logic  [       2:0] m_axi_awsize,
    output logic  [       1:0] m_axi_awburst,
    output logic  [       3:0] m_axi_awcache,
    output logic  [       2:0] m_axi_awprot,
    output logic               m_axi_awvalid,
    input  logic               m_axi_awready,
    output data_t              m_axi_wdata,
    output logic  [STRB_W-1:0] m_axi_wstrb,
    output logic               m_axi_wlast,
    output logic               m_axi_wvalid,
    input  logic               m_axi_wready,
    input  logic  [  ID_W-1:0] m_axi_bid,
    input  resp_t              m_axi_bresp,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    output logic  [  ID_W-1:0] m_axi_arid,
    output addr_t              m_axi_araddr,
    output logic  [       7:0] m_axi_arlen,
    output logic  [       2:0] m_axi_arsize,
    output logic  [       1:0] m_axi_arburst,
    output logic  [       3:0] m_axi_arcache,
    output logic  [       2:0] m_axi_arprot,
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    input  logic  [  ID_W-1:0] m_axi_rid,
    input  data_t              m_axi_rdata,
    input  resp_t              m_axi_rresp,
    input  logic               m_axi_rlast,
    input  logic               m_axi_rvalid,
    output logic               m_axi_rready,

    // APB4 SUBORDINATE
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] s_apb_paddr,
    input  logic [  APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] s_apb_pstrb,
    input  logic [             2:0] s_apb_pprot,
    output logic [  APB_DATA_W-1:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,

    output logic irq
);

  // RESET AND CLOCKS
  logic rst_sync_n;
  logic [GATED_UNITS-1:0] fe_top_clock_enable;
  logic [GATED_UNITS-1:0] unit_clk;

  shr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  for (genvar unit = 0; unit < GATED_UNITS; unit++) begin : g_clock_gate
    shr_clock_gate u_clock_gate (
        .clk        (clk),
        .enable     (fe_top_clock_enable[unit]),
        .test_enable(1'b0),
        .clk_gated  (unit_clk[unit])
    );
  end

  // FRONT END TO THE REST
  logic fe_axi_rd_valid;
  logic axi_fe_rd_ready;
  rd_req_t fe_axi_rd_req;
  logic axi_fe_beat_valid;
  logic fe_axi_beat_ready;
  stream_t axi_fe_beat;
  logic fe_axi_wr_valid;
  logic axi_fe_wr_ready;
  wr_beat_t fe_axi_wr;
  logic axi_fe_b_valid;
  resp_t axi_fe_b_resp;
  err_capture_t axi_fe_err;
  logic axi_fe_busy;
  logic axi_fe_read_beat;
  logic fe_walker_dispatch_valid;
  logic walker_fe_dispatch_ready;
  job_t fe_walker_dispatch_job;
  job_params_t [JOBS-1:0] fe_all_job_params;
  logic walker_fe_done_valid;
  done_t walker_fe_done;
  logic output_fe_done_valid;
  done_t output_fe_done;
  logic walker_fe_pass1;
  logic walker_fe_pass2;

  // WALKER AND AXI ENGINE
  logic walker_axi_rd_valid;
  logic axi_walker_rd_ready;
  rd_req_t walker_axi_rd_req;
  logic axi_walker_rd_error_valid;
  job_t axi_walker_rd_error_job;
  logic axi_walker_beat_valid;
  logic walker_axi_beat_ready;
  stream_t axi_walker_beat;
  logic walker_axi_summary_wr_valid;
  logic axi_walker_summary_wr_ready;
  wr_beat_t walker_axi_summary_wr;
  logic axi_walker_summary_b_valid;
  resp_t axi_walker_summary_b_resp;
  logic walker_axi_list_wr_valid;
  logic axi_walker_list_wr_ready;
  wr_beat_t walker_axi_list_wr;
  logic axi_walker_list_b_valid;
  resp_t axi_walker_list_b_resp;

  // DATAPATH
  logic axi_mul_beat_valid;
  logic mul_axi_beat_ready;
  stream_t axi_mul_beat;
  logic mul_topk_score_valid;
  logic topk_mul_score_ready;
  score_t mul_topk_score;
  logic topk_walker_scan_valid;
  logic walker_topk_scan_ready;
  scan_t topk_walker_scan;
  logic mul_softmax_logit_valid;
  logic softmax_mul_logit_ready;
  logit_t mul_softmax_logit;
  logic softmax_mul_prob_valid;
  logic mul_softmax_prob_ready;
  prob_page_t softmax_mul_prob;
  logic mul_output_product_valid;
  logic output_mul_product_ready;
  product_t mul_output_product;
  logic softmax_output_sums_valid;
  logic output_softmax_sums_ready;
  sums_t softmax_output_sums;
  logic output_axi_wr_valid;
  logic axi_output_wr_ready;
  wr_beat_t output_axi_wr;
  logic axi_output_b_valid;
  resp_t axi_output_b_resp;

  // UNITS
  shr_frontend u_frontend (
      .clk                     (clk),
      .rst_n                   (rst_sync_n),
      .apb_psel                (s_apb_psel),
      .apb_penable             (s_apb_penable),
      .apb_pwrite              (s_apb_pwrite),
      .apb_paddr               (s_apb_paddr),
      .apb_pwdata              (s_apb_pwdata),
      .apb_pstrb               (s_apb_pstrb),
      .apb_pprot               (s_apb_pprot),
      .apb_prdata              (s_apb_prdata),
      .apb_pready              (s_apb_pready),
      .apb_pslverr             (s_apb_pslverr),
      .irq                     (irq),
      .fe_axi_rd_valid         (fe_axi_rd_valid),
      .axi_fe_rd_ready         (axi_fe_rd_ready),
      .fe_axi_rd_req           (fe_axi_rd_req),
      .axi_fe_beat_valid       (axi_fe_beat_valid),
      .fe_axi_beat_ready       (fe_axi_beat_ready),
      .axi_fe_beat             (axi_fe_beat),
      .fe_axi_wr_valid         (fe_axi_wr_valid),
      .axi_fe_wr_ready         (axi_fe_wr_ready),
      .fe_axi_wr               (fe_axi_wr),
      .axi_fe_b_valid          (axi_fe_b_valid),
      .axi_fe_b_resp           (axi_fe_b_resp),
      .axi_fe_err              (axi_fe_err),
      .axi_fe_busy             (axi_fe_busy),
      .axi_fe_read_beat        (axi_fe_read_beat),
      .fe_walker_dispatch_valid(fe_walker_dispatch_valid),
      .walker_fe_dispatch_ready(walker_fe_dispatch_ready),
      .fe_walker_dispatch_job  (fe_walker_dispatch_job),
      .fe_all_job_params       (fe_all_job_params),
      .walker_fe_done_valid    (walker_fe_done_valid),
      .walker_fe_done          (walker_fe_done),
      .output_fe_done_valid    (output_fe_done_valid),
      .output_fe_done          (output_fe_done),
      .walker_fe_pass1         (walker_fe_pass1),
      .walker_fe_pass2         (walker_fe_pass2),
      .fe_top_clock_enable     (fe_top_clock_enable)
  );

  shr_walker u_walker (
      .clk                        (unit_clk[UNIT_WALKER]),
      .rst_n                      (rst_sync_n),
      .fe_walker_dispatch_valid   (fe_walker_dispatch_valid),
      .walker_fe_dispatch_ready   (walker_fe_dispatch_ready),
      .fe_walker_dispatch_job     (fe_walker_dispatch_job),
      .fe_all_job_params          (fe_all_job_params),
      .walker_fe_done_valid       (walker_fe_done_valid),
      .walker_fe_done             (walker_fe_done),
      .walker_fe_pass1            (walker_fe_pass1),
      .walker_fe_pass2            (walker_fe_pass2),
      .walker_axi_rd_valid        (walker_axi_rd_valid),
      .axi_walker_rd_ready        (axi_walker_rd_ready),
      .walker_axi_rd_req          (walker_axi_rd_req),
      .axi_walker_rd_error_valid  (axi_walker_rd_error_valid),
      .axi_walker_rd_error_job    (axi_walker_rd_error_job),
      .axi_walker_beat_valid      (axi_walker_beat_valid),
      .walker_axi_beat_ready      (walker_axi_beat_ready),
      .axi_walker_beat            (axi_walker_beat),
      .topk_walker_scan_valid     (topk_walker_scan_valid),
      .walker_topk_scan_ready     (walker_topk_scan_ready),
      .topk_walker_scan           (topk_walker_scan),
      .walker_axi_summary_wr_valid(walker_axi_summary_wr_valid),
      .axi_walker_summary_wr_ready(axi_walker_summary_wr_ready),
      .walker_axi_summary_wr      (walker_axi_summary_wr),
      .axi_walker_summary_b_valid (axi_walker_summary_b_valid),
      .axi_walker_summary_b_resp  (axi_walker_summary_b_resp),
      .walker_axi_list_wr_valid   (walker_axi_list_wr_valid),
      .axi_walker_list_wr_ready   (axi_walker_list_wr_ready),
      .walker_axi_list_wr         (walker_axi_list_wr),
      .axi_walker_list_b_valid    (axi_walker_list_b_valid),
      .axi_walker_list_b_resp     (axi_walker_list_b_resp)
  );

  shr_axi u_axi (
      .clk                        (unit_clk[UNIT_AXI]),
      .rst_n                      (rst_sync_n),
      .m_axi_awid                 (m_axi_awid),
      .m_axi_awaddr               (m_axi_awaddr),
      .m_axi_awlen                (m_axi_awlen),
      .m_axi_awsize               (m_axi_awsize),
      .m_axi_awburst              (m_axi_awburst),
      .m_axi_awcache              (m_axi_awcache),
      .m_axi_awprot               (m_axi_awprot),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_awready              (m_axi_awready),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .m_axi_bid                  (m_axi_bid),
      .m_axi_bresp                (m_axi_bresp),
      .m_axi_bvalid               (m_axi_bvalid),
      .m_axi_bready               (m_axi_bready),
      .m_axi_arid                 (m_axi_arid),
      .m_axi_araddr               (m_axi_araddr),
      .m_axi_arlen                (m_axi_arlen),
      .m_axi_arsize               (m_axi_arsize),
      .m_axi_arburst              (m_axi_arburst),
      .m_axi_arcache              (m_axi_arcache),
      .m_axi_arprot               (m_axi_arprot),
      .m_axi_arvalid              (m_axi_arvalid),
      .m_axi_arready              (m_axi_arready),
      .m_axi_rid                  (m_axi_rid),
      .m_axi_rdata                (m_axi_rdata),
      .m_axi_rresp                (m_axi_rresp),
      .m_axi_rlast                (m_axi_rlast),
      .m_axi_rvalid               (m_axi_rvalid),
      .m_axi_rready               (m_axi_rready),
      .fe_axi_rd_valid            (fe_axi_rd_valid),
      .axi_fe_rd_ready            (axi_fe_rd_ready),
      .fe_axi_rd_req              (fe_axi_rd_req),
      .walker_axi_rd_valid        (walker_axi_rd_valid),
      .axi_walker_rd_ready        (axi_walker_rd_ready),
      .walker_axi_rd_req          (walker_axi_rd_req),
      .axi_walker_rd_error_valid  (axi_walker_rd_error_valid),
      .axi_walker_rd_error_job    (axi_walker_rd_error_job),
      .axi_fe_beat_valid          (axi_fe_beat_valid),
      .fe_axi_beat_ready          (fe_axi_beat_ready),
      .axi_fe_beat                (axi_fe_beat),
      .axi_walker_beat_valid      (axi_walker_beat_valid),
      .walker_axi_beat_ready      (walker_axi_beat_ready),
      .axi_walker_beat            (axi_walker_beat),
      .axi_mul_beat_valid         (axi_mul_beat_valid),
      .mul_axi_beat_ready         (mul_axi_beat_ready),
      .axi_mul_beat               (axi_mul_beat),
      .output_axi_wr_valid        (output_axi_wr_valid),
      .axi_output_wr_ready        (axi_output_wr_ready),
      .output_axi_wr              (output_axi_wr),
      .axi_output_b_valid         (axi_output_b_valid),
      .axi_output_b_resp          (axi_output_b_resp),
      .walker_axi_summary_wr_valid(walker_axi_summary_wr_valid),
      .axi_walker_summary_wr_ready(axi_walker_summary_wr_ready),
      .walker_axi_summary_wr      (walker_axi_summary_wr),
      .axi_walker_summary_b_valid (axi_walker_summary_b_valid),
      .axi_walker_summary_b_resp  (axi_walker_summary_b_resp),
      .walker_axi_list_wr_valid   (walker_axi_list_wr_valid),
      .axi_walker_list_wr_ready   (axi_walker_list_wr_ready),
      .walker_axi_list_wr         (walker_axi_list_wr),
      .axi_walker_list_b_valid    (axi_walker_list_b_valid),
      .axi_walker_list_b_resp     (axi_walker_list_b_resp),
      .fe_axi_wr_valid            (fe_axi_wr_valid),
      .axi_fe_wr_ready            (axi_fe_wr_ready),
      .fe_axi_wr                  (fe_axi_wr),
      .axi_fe_b_valid             (axi_fe_b_valid),
      .axi_fe_b_resp              (axi_fe_b_resp),
      .axi_fe_err                 (axi_fe_err),
      .axi_fe_busy                (axi_fe_busy),
      .axi_fe_read_beat           (axi_fe_read_beat)
  );

  shr_mul_array u_mul_array (
      .clk                     (unit_clk[UNIT_MUL_ARRAY]),
      .rst_n                   (rst_sync_n),
      .fe_all_job_params       (fe_all_job_params),
      .axi_mul_beat_valid      (axi_mul_beat_valid),
      .mul_axi_beat_ready      (mul_axi_beat_ready),
      .axi_mul_beat            (axi_mul_beat),
      .mul_topk_score_valid    (mul_topk_score_valid),
      .topk_mul_score_ready    (topk_mul_score_ready),
      .mul_topk_score          (mul_topk_score),
      .mul_softmax_logit_valid (mul_softmax_logit_valid),
      .softmax_mul_logit_ready (softmax_mul_logit_ready),
      .mul_softmax_logit       (mul_softmax_logit),
      .softmax_mul_prob_valid  (softmax_mul_prob_valid),
      .mul_softmax_prob_ready  (mul_softmax_prob_ready),
      .softmax_mul_prob        (softmax_mul_prob),
      .mul_output_product_valid(mul_output_product_valid),
      .output_mul_product_ready(output_mul_product_ready),
      .mul_output_product      (mul_output_product)
  );

  shr_topk #(
      .HEAP_SIZE(256)
  ) u_topk (
      .clk                   (unit_clk[UNIT_TOPK]),
      .rst_n                 (rst_sync_n),
      .fe_all_job_params     (fe_all_job_params),
      .mul_topk_score_valid  (mul_topk_score_valid),
      .topk_mul_score_ready  (topk_mul_score_ready),
      .mul_topk_score        (mul_topk_score),
      .topk_walker_scan_valid(topk_walker_scan_valid),
      .walker_topk_scan_ready(walker_topk_scan_ready),
      .topk_walker_scan      (topk_walker_scan)
  );

  shr_softmax u_softmax (
      .clk                      (unit_clk[UNIT_SOFTMAX]),
      .rst_n                    (rst_sync_n),
      .fe_all_job_params        (fe_all_job_params),
      .mul_softmax_logit_valid  (mul_softmax_logit_valid),
      .softmax_mul_logit_ready  (softmax_mul_logit_ready),
      .mul_softmax_logit        (mul_softmax_logit),
      .softmax_mul_prob_valid   (softmax_mul_prob_valid),
      .mul_softmax_prob_ready   (mul_softmax_prob_ready),
      .softmax_mul_prob         (softmax_mul_prob),
      .softmax_output_sums_valid(softmax_output_sums_valid),
      .output_softmax_sums_ready(output_softmax_sums_ready),
      .softmax_output_sums      (softmax_output_sums)
  );

  shr_output u_output (
      .clk                      (unit_clk[UNIT_OUTPUT]),
      .rst_n                    (rst_sync_n),
      .fe_all_job_params        (fe_all_job_params),
      .mul_output_product_valid (mul_output_product_valid),
      .output_mul_product_ready (output_mul_product_ready),
      .mul_output_product       (mul_output_product),
      .softmax_output_sums_valid(softmax_output_sums_valid),
      .output_softmax_sums_ready(output_softmax_sums_ready),
      .softmax_output_sums      (softmax_output_sums),
      .output_axi_wr_valid      (output_axi_wr_valid),
      .axi_output_wr_ready      (axi_output_wr_ready),
      .output_axi_wr            (output_axi_wr),
      .axi_output_b_valid       (axi_output_b_valid),
      .axi_output_b_resp        (axi_output_b_resp),
      .output_fe_done_valid     (output_fe_done_valid),
      .output_fe_done           (output_fe_done)
  );

endmodule
