// FP8 KV-page quantizer: five units on one clock, one AXI4 manager and one APB4 subordinate.
module shr_kvq
  import shr_kvq_pkg::*;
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
  logic [KVQ_GATED_UNITS-1:0] fe_top_clock_enable;
  logic [KVQ_GATED_UNITS-1:0] unit_clk;

  shr_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_sync_n)
  );

  for (genvar unit = 0; unit < KVQ_GATED_UNITS; unit++) begin : g_clock_gate
    shr_clock_gate u_clock_gate (
        .clk        (clk),
        .enable     (fe_top_clock_enable[unit]),
        .test_enable(1'b0),
        .clk_gated  (unit_clk[unit])
    );
  end

  // FRONT END AND READER
  logic fe_reader_desc_valid;
  logic reader_fe_desc_ready;
  addr_t fe_reader_desc_addr;
  logic fe_reader_job_valid;
  logic reader_fe_job_ready;
  kvq_job_t fe_reader_job;
  logic reader_fe_err_valid;
  err_event_t reader_fe_err;
  logic reader_fe_idle;

  // PAGE BUFFER
  logic buffer_fe_desc_valid;
  kvq_beat_t buffer_fe_desc;
  logic buffer_reader_table_valid;
  kvq_beat_t buffer_reader_table;
  logic reader_buffer_alloc_valid;
  slot_t reader_buffer_alloc_slot;
  slot_entry_t reader_buffer_alloc;
  logic buffer_reader_stop_valid;
  job_t buffer_reader_stop_job;
  logic buffer_reader_marker_free;
  logic buffer_fe_err_valid;
  err_event_t buffer_fe_err;
  logic buffer_fe_read_beat;
  logic buffer_fe_idle;

  // QUANTIZER
  logic buffer_quant_half_valid;
  logic quant_buffer_half_ready;
  half_ready_t buffer_quant_half;
  logic quant_buffer_read_valid;
  slot_t quant_buffer_read_slot;
  word_t quant_buffer_read_word;
  logic buffer_quant_read_valid;
  data_t buffer_quant_read_data;
  logic quant_reader_free;
  logic quant_fe_idle;

  // WRITER
  logic quant_writer_header_valid;
  logic writer_quant_header_ready;
  write_header_t quant_writer_header;
  logic quant_writer_beat_valid;
  logic writer_quant_beat_ready;
  data_t quant_writer_beat;
  logic writer_reader_stop_valid;
  job_t writer_reader_stop_job;
  logic writer_fe_done_valid;
  job_done_t writer_fe_done;
  logic fe_writer_comp_valid;
  logic writer_fe_comp_ready;
  completion_t fe_writer_comp;
  logic writer_fe_comp_b_valid;
  resp_t writer_fe_comp_b_resp;
  comp_tag_t writer_fe_comp_b_tag;
  logic writer_fe_err_valid;
  err_event_t writer_fe_err;
  logic writer_fe_write_beat;
  logic writer_fe_idle;

  // UNITS
  shr_kvq_frontend u_frontend (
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
      .fe_reader_desc_valid  (fe_reader_desc_valid),
      .reader_fe_desc_ready  (reader_fe_desc_ready),
      .fe_reader_desc_addr   (fe_reader_desc_addr),
      .buffer_fe_desc_valid  (buffer_fe_desc_valid),
      .buffer_fe_desc        (buffer_fe_desc),
      .fe_reader_job_valid   (fe_reader_job_valid),
      .reader_fe_job_ready   (reader_fe_job_ready),
      .fe_reader_job         (fe_reader_job),
      .writer_fe_done_valid  (writer_fe_done_valid),
      .writer_fe_done        (writer_fe_done),
      .fe_writer_comp_valid  (fe_writer_comp_valid),
      .writer_fe_comp_ready  (writer_fe_comp_ready),
      .fe_writer_comp        (fe_writer_comp),
      .writer_fe_comp_b_valid(writer_fe_comp_b_valid),
      .writer_fe_comp_b_resp (writer_fe_comp_b_resp),
      .writer_fe_comp_b_tag  (writer_fe_comp_b_tag),
      .reader_fe_err_valid   (reader_fe_err_valid),
      .reader_fe_err         (reader_fe_err),
      .buffer_fe_err_valid   (buffer_fe_err_valid),
      .buffer_fe_err         (buffer_fe_err),
      .writer_fe_err_valid   (writer_fe_err_valid),
      .writer_fe_err         (writer_fe_err),
      .buffer_fe_read_beat   (buffer_fe_read_beat),
      .writer_fe_write_beat  (writer_fe_write_beat),
      .reader_fe_idle        (reader_fe_idle),
      .buffer_fe_idle        (buffer_fe_idle),
      .quant_fe_idle         (quant_fe_idle),
      .writer_fe_idle        (writer_fe_idle),
      .fe_top_clock_enable   (fe_top_clock_enable)
  );

  shr_kvq_reader u_reader (
      .clk                      (unit_clk[KVQ_UNIT_READER]),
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
      .buffer_fe_desc_valid     (buffer_fe_desc_valid),
      .fe_reader_job_valid      (fe_reader_job_valid),
      .reader_fe_job_ready      (reader_fe_job_ready),
      .fe_reader_job            (fe_reader_job),
      .buffer_reader_table_valid(buffer_reader_table_valid),
      .buffer_reader_table      (buffer_reader_table),
      .reader_buffer_alloc_valid(reader_buffer_alloc_valid),
      .reader_buffer_alloc_slot (reader_buffer_alloc_slot),
      .reader_buffer_alloc      (reader_buffer_alloc),
      .quant_reader_free        (quant_reader_free),
      .buffer_reader_stop_valid (buffer_reader_stop_valid),
      .buffer_reader_stop_job   (buffer_reader_stop_job),
      .buffer_reader_marker_free(buffer_reader_marker_free),
      .writer_reader_stop_valid (writer_reader_stop_valid),
      .writer_reader_stop_job   (writer_reader_stop_job),
      .reader_fe_err_valid      (reader_fe_err_valid),
      .reader_fe_err            (reader_fe_err),
      .reader_fe_idle           (reader_fe_idle)
  );

  shr_kvq_buffer u_buffer (
      .clk                      (unit_clk[KVQ_UNIT_BUFFER]),
      .rst_n                    (rst_sync_n),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rlast              (m_axi_rlast),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .reader_buffer_alloc_valid(reader_buffer_alloc_valid),
      .reader_buffer_alloc_slot (reader_buffer_alloc_slot),
      .reader_buffer_alloc      (reader_buffer_alloc),
      .buffer_fe_desc_valid     (buffer_fe_desc_valid),
      .buffer_fe_desc           (buffer_fe_desc),
      .buffer_reader_table_valid(buffer_reader_table_valid),
      .buffer_reader_table      (buffer_reader_table),
      .buffer_reader_stop_valid (buffer_reader_stop_valid),
      .buffer_reader_stop_job   (buffer_reader_stop_job),
      .buffer_reader_marker_free(buffer_reader_marker_free),
      .buffer_quant_half_valid  (buffer_quant_half_valid),
      .quant_buffer_half_ready  (quant_buffer_half_ready),
      .buffer_quant_half        (buffer_quant_half),
      .quant_buffer_read_valid  (quant_buffer_read_valid),
      .quant_buffer_read_slot   (quant_buffer_read_slot),
      .quant_buffer_read_word   (quant_buffer_read_word),
      .buffer_quant_read_valid  (buffer_quant_read_valid),
      .buffer_quant_read_data   (buffer_quant_read_data),
      .buffer_fe_err_valid      (buffer_fe_err_valid),
      .buffer_fe_err            (buffer_fe_err),
      .buffer_fe_read_beat      (buffer_fe_read_beat),
      .buffer_fe_idle           (buffer_fe_idle)
  );

  shr_kvq_quant u_quant (
      .clk                      (unit_clk[KVQ_UNIT_QUANT]),
      .rst_n                    (rst_sync_n),
      .buffer_quant_half_valid  (buffer_quant_half_valid),
      .quant_buffer_half_ready  (quant_buffer_half_ready),
      .buffer_quant_half        (buffer_quant_half),
      .quant_buffer_read_valid  (quant_buffer_read_valid),
      .quant_buffer_read_slot   (quant_buffer_read_slot),
      .quant_buffer_read_word   (quant_buffer_read_word),
      .buffer_quant_read_valid  (buffer_quant_read_valid),
      .buffer_quant_read_data   (buffer_quant_read_data),
      .quant_reader_free        (quant_reader_free),
      .quant_writer_header_valid(quant_writer_header_valid),
      .writer_quant_header_ready(writer_quant_header_ready),
      .quant_writer_header      (quant_writer_header),
      .quant_writer_beat_valid  (quant_writer_beat_valid),
      .writer_quant_beat_ready  (writer_quant_beat_ready),
      .quant_writer_beat        (quant_writer_beat),
      .quant_fe_idle            (quant_fe_idle)
  );

  shr_kvq_writer u_writer (
      .clk                      (unit_clk[KVQ_UNIT_WRITER]),
      .rst_n                    (rst_sync_n),
      .m_axi_awid               (m_axi_awid),
      .m_axi_awaddr             (m_axi_awaddr),
      .m_axi_awlen              (m_axi_awlen),
      .m_axi_awsize             (m_axi_awsize),
      .m_axi_awburst            (m_axi_awburst),
      .m_axi_awcache            (m_axi_awcache),
      .m_axi_awprot             (m_axi_awprot),
      .m_axi_awvalid            (m_axi_awvalid),
      .m_axi_awready            (m_axi_awready),
      .m_axi_wdata              (m_axi_wdata),
      .m_axi_wstrb              (m_axi_wstrb),
      .m_axi_wlast              (m_axi_wlast),
      .m_axi_wvalid             (m_axi_wvalid),
      .m_axi_wready             (m_axi_wready),
      .m_axi_bid                (m_axi_bid),
      .m_axi_bresp              (m_axi_bresp),
      .m_axi_bvalid             (m_axi_bvalid),
      .m_axi_bready             (m_axi_bready),
      .quant_writer_header_valid(quant_writer_header_valid),
      .writer_quant_header_ready(writer_quant_header_ready),
      .quant_writer_header      (quant_writer_header),
      .quant_writer_beat_valid  (quant_writer_beat_valid),
      .writer_quant_beat_ready  (writer_quant_beat_ready),
      .quant_writer_beat        (quant_writer_beat),
      .writer_reader_stop_valid (writer_reader_stop_valid),
      .writer_reader_stop_job   (writer_reader_stop_job),
      .writer_fe_done_valid     (writer_fe_done_valid),
      .writer_fe_done           (writer_fe_done),
      .fe_writer_comp_valid     (fe_writer_comp_valid),
      .writer_fe_comp_ready     (writer_fe_comp_ready),
      .fe_writer_comp           (fe_writer_comp),
      .writer_fe_comp_b_valid   (writer_fe_comp_b_valid),
      .writer_fe_comp_b_resp    (writer_fe_comp_b_resp),
      .writer_fe_comp_b_tag     (writer_fe_comp_b_tag),
      .writer_fe_err_valid      (writer_fe_err_valid),
      .writer_fe_err            (writer_fe_err),
      .writer_fe_write_beat     (writer_fe_write_beat),
      .writer_fe_idle           (writer_fe_idle)
  );

endmodule
