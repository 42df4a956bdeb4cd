// Top-p sampler: six units on one clock, one AXI4 manager and one APB4 subordinate.
module shr_topp
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 MANAGER
    output id_t                m_axi_awid,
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
    input  id_t                m_axi_bid,
    input  resp_t              m_axi_bresp,
    input  logic               m_axi_bvalid,
    output logic               m_axi_bready,
    output id_t                m_axi_arid,
    output addr_t              m_axi_araddr,
    output logic  [       7:0] m_axi_arlen,
    output logic  [       2:0] m_axi_arsize,
    output logic  [       1:0] m_axi_arburst,
    output logic  [       3:0] m_axi_arcache,
    output logic  [       2:0] m_axi_arprot,
    output logic               m_axi_arvalid,
    input  logic               m_axi_arready,
    input  id_t                m_axi_rid,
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
  logic [TOPP_GATED_UNITS-1:0] fe_top_clock_enable;
  logic [TOPP_GATED_UNITS-1:0] unit_clk;

  shr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  for (genvar unit = 0; unit < TOPP_GATED_UNITS; unit++) begin : g_clock_gate
    shr_clock_gate u_clock_gate (
        .clk        (clk),
        .enable     (fe_top_clock_enable[unit]),
        .test_enable(1'b0),
        .clk_gated  (unit_clk[unit])
    );
  end

  // DESCRIPTORS AND JOBS
  logic fe_reader_desc_valid;
  logic reader_fe_desc_ready;
  addr_t fe_reader_desc_addr;
  logic buffer_fe_desc_valid;
  desc_beat_t buffer_fe_desc;
  logic fe_reader_job_valid;
  logic reader_fe_job_ready;
  topp_job_t fe_reader_job;
  logic fe_units_job_valid;
  topp_job_t fe_units_job;

  // READ STREAM
  logic reader_buffer_entry_valid;
  side_entry_t reader_buffer_entry;
  logic buffer_reader_read_done;
  logic buffer_reader_beat_free;
  logic buffer_reader_entry_free;
  logic buffer_lanes_beat_valid;
  stream_beat_t buffer_lanes_beat;

  // HOLDS, CUTS AND SKIPS
  logic lanes_buffer_max_ready_valid;
  job_t lanes_buffer_max_ready_job;
  logic hist_buffer_bin_ready_valid;
  job_t hist_buffer_bin_ready_job;
  logic select_buffer_sample_ready_valid;
  job_t select_buffer_sample_ready_job;
  logic lanes_stream_cut_valid;
  job_t lanes_stream_cut_job;
  logic hist_stream_cut_valid;
  job_t hist_stream_cut_job;
  logic select_stream_cut_valid;
  job_t select_stream_cut_job;
  logic hist_stream_skip_valid;
  job_t hist_stream_skip_job;

  // LANES, HISTOGRAM AND SELECTOR
  logic lanes_hist_beat_valid;
  lane_beat_t lanes_hist_beat;
  logic lanes_select_beat_valid;
  lane_beat_t lanes_select_beat;
  logic hist_select_total_valid;
  total_t hist_select_total;
  logic select_hist_target_valid;
  target_t select_hist_target;
  logic hist_select_nucleus_valid;
  nucleus_t hist_select_nucleus;
  logic hist_select_end_valid;
  job_end_t hist_select_end;
  logic select_fe_result_valid;
  job_result_t select_fe_result;

  // ERRORS, COUNTERS AND IDLE FLAGS
  logic buffer_fe_err_valid;
  err_event_t buffer_fe_err;
  logic buffer_fe_read_beat;
  logic reader_fe_idle;
  logic buffer_fe_idle;
  logic lanes_fe_idle;
  logic hist_fe_idle;
  logic select_fe_idle;

  // UNITS
  shr_topp_frontend u_frontend (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .apb_psel              (s_apb_psel),
      .apb_penable           (s_apb_penable),
      .apb_pwrite            (s_apb_pwrite),
      .apb_paddr             (s_apb_paddr),
      .apb_pwdata            (s_apb_pwdata),
      .apb_pstrb             (s_apb_pstrb),
      .apb_pprot             (s_apb_pprot),
      .apb_prdata            (s_apb_prdata),
      .apb_pready            (s_apb_pready),
      .apb_pslverr           (s_apb_pslverr),
      .irq                   (irq),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .fe_reader_desc_valid  (fe_reader_desc_valid),
      .reader_fe_desc_ready  (reader_fe_desc_ready),
      .fe_reader_desc_addr   (fe_reader_desc_addr),
      .buffer_fe_desc_valid  (buffer_fe_desc_valid),
      .buffer_fe_desc        (buffer_fe_desc),
      .fe_reader_job_valid   (fe_reader_job_valid),
      .reader_fe_job_ready   (reader_fe_job_ready),
      .fe_reader_job         (fe_reader_job),
      .fe_units_job_valid    (fe_units_job_valid),
      .fe_units_job          (fe_units_job),
      .select_fe_result_valid(select_fe_result_valid),
      .select_fe_result      (select_fe_result),
      .buffer_fe_err_valid   (buffer_fe_err_valid),
      .buffer_fe_err         (buffer_fe_err),
      .buffer_fe_read_beat   (buffer_fe_read_beat),
      .reader_fe_idle        (reader_fe_idle),
      .buffer_fe_idle        (buffer_fe_idle),
      .lanes_fe_idle         (lanes_fe_idle),
      .hist_fe_idle          (hist_fe_idle),
      .select_fe_idle        (select_fe_idle),
      .fe_top_clock_enable   (fe_top_clock_enable)
  );

  shr_topp_reader u_reader (
      .clk                      (unit_clk[TOPP_UNIT_READER]),
      .rst_n                    (rst_sync_n),
      .m_axi_arid               (m_axi_arid),
      .m_axi_araddr             (m_axi_araddr),
      .m_axi_arlen              (m_axi_arlen),
      .m_axi_arsize             (m_axi_arsize),
      .m_axi_arburst            (m_axi_arburst),
      .m_axi_arcache            (m_axi_arcache),
      .m_axi_arprot             (m_axi_arprot),
      .m_axi_arvalid            (m_axi_arvalid),
      .m_axi_arready            (m_axi_arready),
      .fe_reader_desc_valid     (fe_reader_desc_valid),
      .reader_fe_desc_ready     (reader_fe_desc_ready),
      .fe_reader_desc_addr      (fe_reader_desc_addr),
      .fe_reader_job_valid      (fe_reader_job_valid),
      .reader_fe_job_ready      (reader_fe_job_ready),
      .fe_reader_job            (fe_reader_job),
      .reader_buffer_entry_valid(reader_buffer_entry_valid),
      .reader_buffer_entry      (reader_buffer_entry),
      .buffer_reader_read_done  (buffer_reader_read_done),
      .buffer_reader_beat_free  (buffer_reader_beat_free),
      .buffer_reader_entry_free (buffer_reader_entry_free),
      .lanes_stream_cut_valid   (lanes_stream_cut_valid),
      .lanes_stream_cut_job     (lanes_stream_cut_job),
      .hist_stream_cut_valid    (hist_stream_cut_valid),
      .hist_stream_cut_job      (hist_stream_cut_job),
      .select_stream_cut_valid  (select_stream_cut_valid),
      .select_stream_cut_job    (select_stream_cut_job),
      .hist_stream_skip_valid   (hist_stream_skip_valid),
      .hist_stream_skip_job     (hist_stream_skip_job),
      .reader_fe_idle           (reader_fe_idle)
  );

  shr_topp_buffer u_buffer (
      .clk                             (unit_clk[TOPP_UNIT_BUFFER]),
      .rst_n                           (rst_sync_n),
      .m_axi_rid                       (m_axi_rid),
      .m_axi_rdata                     (m_axi_rdata),
      .m_axi_rresp                     (m_axi_rresp),
      .m_axi_rlast                     (m_axi_rlast),
      .m_axi_rvalid                    (m_axi_rvalid),
      .m_axi_rready                    (m_axi_rready),
      .reader_buffer_entry_valid       (reader_buffer_entry_valid),
      .reader_buffer_entry             (reader_buffer_entry),
      .buffer_reader_read_done         (buffer_reader_read_done),
      .buffer_reader_beat_free         (buffer_reader_beat_free),
      .buffer_reader_entry_free        (buffer_reader_entry_free),
      .buffer_fe_desc_valid            (buffer_fe_desc_valid),
      .buffer_fe_desc                  (buffer_fe_desc),
      .fe_units_job_valid              (fe_units_job_valid),
      .fe_units_job                    (fe_units_job),
      .lanes_buffer_max_ready_valid    (lanes_buffer_max_ready_valid),
      .lanes_buffer_max_ready_job      (lanes_buffer_max_ready_job),
      .hist_buffer_bin_ready_valid     (hist_buffer_bin_ready_valid),
      .hist_buffer_bin_ready_job       (hist_buffer_bin_ready_job),
      .select_buffer_sample_ready_valid(select_buffer_sample_ready_valid),
      .select_buffer_sample_ready_job  (select_buffer_sample_ready_job),
      .lanes_stream_cut_valid          (lanes_stream_cut_valid),
      .lanes_stream_cut_job            (lanes_stream_cut_job),
      .hist_stream_cut_valid           (hist_stream_cut_valid),
      .hist_stream_cut_job             (hist_stream_cut_job),
      .select_stream_cut_valid         (select_stream_cut_valid),
      .select_stream_cut_job           (select_stream_cut_job),
      .hist_stream_skip_valid          (hist_stream_skip_valid),
      .hist_stream_skip_job            (hist_stream_skip_job),
      .buffer_lanes_beat_valid         (buffer_lanes_beat_valid),
      .buffer_lanes_beat               (buffer_lanes_beat),
      .buffer_fe_err_valid             (buffer_fe_err_valid),
      .buffer_fe_err                   (buffer_fe_err),
      .buffer_fe_read_beat             (buffer_fe_read_beat),
      .buffer_fe_idle                  (buffer_fe_idle)
  );

  shr_topp_lanes u_lanes (
      .clk                         (unit_clk[TOPP_UNIT_LANES]),
      .rst_n                       (rst_sync_n),
      .fe_units_job_valid          (fe_units_job_valid),
      .fe_units_job                (fe_units_job),
      .buffer_lanes_beat_valid     (buffer_lanes_beat_valid),
      .buffer_lanes_beat           (buffer_lanes_beat),
      .lanes_hist_beat_valid       (lanes_hist_beat_valid),
      .lanes_hist_beat             (lanes_hist_beat),
      .lanes_select_beat_valid     (lanes_select_beat_valid),
      .lanes_select_beat           (lanes_select_beat),
      .lanes_buffer_max_ready_valid(lanes_buffer_max_ready_valid),
      .lanes_buffer_max_ready_job  (lanes_buffer_max_ready_job),
      .lanes_stream_cut_valid      (lanes_stream_cut_valid),
      .lanes_stream_cut_job        (lanes_stream_cut_job),
      .lanes_fe_idle               (lanes_fe_idle)
  );

  shr_topp_hist u_hist (
      .clk                        (unit_clk[TOPP_UNIT_HIST]),
      .rst_n                      (rst_sync_n),
      .lanes_hist_beat_valid      (lanes_hist_beat_valid),
      .lanes_hist_beat            (lanes_hist_beat),
      .hist_select_total_valid    (hist_select_total_valid),
      .hist_select_total          (hist_select_total),
      .select_hist_target_valid   (select_hist_target_valid),
      .select_hist_target         (select_hist_target),
      .hist_select_nucleus_valid  (hist_select_nucleus_valid),
      .hist_select_nucleus        (hist_select_nucleus),
      .hist_buffer_bin_ready_valid(hist_buffer_bin_ready_valid),
      .hist_buffer_bin_ready_job  (hist_buffer_bin_ready_job),
      .hist_stream_cut_valid      (hist_stream_cut_valid),
      .hist_stream_cut_job        (hist_stream_cut_job),
      .hist_stream_skip_valid     (hist_stream_skip_valid),
      .hist_stream_skip_job       (hist_stream_skip_job),
      .hist_select_end_valid      (hist_select_end_valid),
      .hist_select_end            (hist_select_end),
      .hist_fe_idle               (hist_fe_idle)
  );

  shr_topp_select u_select (
      .clk                             (unit_clk[TOPP_UNIT_SELECT]),
      .rst_n                           (rst_sync_n),
      .fe_units_job_valid              (fe_units_job_valid),
      .fe_units_job                    (fe_units_job),
      .lanes_select_beat_valid         (lanes_select_beat_valid),
      .lanes_select_beat               (lanes_select_beat),
      .hist_select_total_valid         (hist_select_total_valid),
      .hist_select_total               (hist_select_total),
      .select_hist_target_valid        (select_hist_target_valid),
      .select_hist_target              (select_hist_target),
      .hist_select_nucleus_valid       (hist_select_nucleus_valid),
      .hist_select_nucleus             (hist_select_nucleus),
      .hist_select_end_valid           (hist_select_end_valid),
      .hist_select_end                 (hist_select_end),
      .select_buffer_sample_ready_valid(select_buffer_sample_ready_valid),
      .select_buffer_sample_ready_job  (select_buffer_sample_ready_job),
      .select_stream_cut_valid         (select_stream_cut_valid),
      .select_stream_cut_job           (select_stream_cut_job),
      .select_fe_result_valid          (select_fe_result_valid),
      .select_fe_result                (select_fe_result),
      .select_fe_idle                  (select_fe_idle)
  );

endmodule
