// Page reader: jobs in order, block-table queue, half-slot allocation and every AR.
module shr_kvq_reader
  import shr_kvq_pkg::*;
  import shr_kvq_reader_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AR CHANNEL
    output id_t         m_axi_arid,
    output addr_t       m_axi_araddr,
    output logic  [7:0] m_axi_arlen,
    output logic  [2:0] m_axi_arsize,
    output logic  [1:0] m_axi_arburst,
    output logic  [3:0] m_axi_arcache,
    output logic  [2:0] m_axi_arprot,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready,

    // FRONT END
    input  logic     fe_reader_desc_valid,
    output logic     reader_fe_desc_ready,
    input  addr_t    fe_reader_desc_addr,
    input  logic     buffer_fe_desc_valid,  // descriptor beat returned
    input  logic     fe_reader_job_valid,
    output logic     reader_fe_job_ready,
    input  kvq_job_t fe_reader_job,

    // PAGE BUFFER
    input  logic        buffer_reader_table_valid,
    input  kvq_beat_t   buffer_reader_table,
    output logic        reader_buffer_alloc_valid,
    output slot_t       reader_buffer_alloc_slot,
    output slot_entry_t reader_buffer_alloc,
    input  logic        buffer_reader_stop_valid,
    input  job_t        buffer_reader_stop_job,
    input  logic        buffer_reader_marker_free,  // an end marker left the buffer's queue

    // QUANTIZER AND WRITER
    input logic quant_reader_free,
    input logic writer_reader_stop_valid,
    input job_t writer_reader_stop_job,

    // STATUS
    output logic       reader_fe_err_valid,
    output err_event_t reader_fe_err,
    output logic       reader_fe_idle
);

  // DESCRIPTOR READS
  // The front end holds a buffer entry for every read it requests, so the reader keeps one
  // request register and counts the reads outstanding on ID 64 only for its idle flag.
  localparam int unsigned DESC_COUNT_W = $clog2(DESC_READS + 1);

  logic desc_pending;
  logic [DESC_COUNT_W-1:0] desc_outstanding;
  addr_t desc_addr;
  logic desc_accept;
  logic desc_taken;
  logic desc_pending_next;
  logic [DESC_COUNT_W-1:0] desc_outstanding_next;

  assign desc_accept = fe_reader_desc_valid && reader_fe_desc_ready;
  assign desc_pending_next = (desc_pending && !desc_taken) || desc_accept;
  assign desc_outstanding_next = desc_outstanding + DESC_COUNT_W'(desc_taken) -
      DESC_COUNT_W'(buffer_fe_desc_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_pending <= 1'b0;
      desc_outstanding <= '0;
      reader_fe_desc_ready <= 1'b0;
    end else begin
      desc_pending <= desc_pending_next;
      desc_outstanding <= desc_outstanding_next;
      reader_fe_desc_ready <= !desc_pending_next;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_accept) desc_addr <= fe_reader_desc_addr;
  end

  // STOPPED JOBS
  // A stop is kept per tag until the tag is dispatched again.
  logic [JOBS-1:0] stopped;
  logic job_accept;

  assign job_accept = fe_reader_job_valid && reader_fe_job_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= '0;
    end else begin
      for (int job = 0; job < JOBS; job++) begin
        if (job_accept && fe_reader_job.job == job_t'(job)) stopped[job] <= 1'b0;
        else if ((buffer_reader_stop_valid && buffer_reader_stop_job == job_t'(job)) ||
                 (writer_reader_stop_valid && writer_reader_stop_job == job_t'(job)))
          stopped[job] <= 1'b1;
      end
    end
  end

  // JOBS AND BLOCK TABLES
  logic head_valid;
  kvq_job_t head_job;
  logic head_pop;
  logic head_closing;
  table_beat_t head_beat;
  logic head_tables_busy;
  logic pair_valid;
  data_t pair_src_data;
  resp_t pair_src_resp;
  data_t pair_dst_data;
  resp_t pair_dst_resp;
  logic pair_pop;
  logic table_req_valid;
  logic table_req_second;
  addr_t table_req_addr;
  logic table_req_taken;
  logic table_idle;

  shr_kvq_reader_table u_table (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fe_reader_job_valid      (fe_reader_job_valid),
      .reader_fe_job_ready      (reader_fe_job_ready),
      .fe_reader_job            (fe_reader_job),
      .head_valid               (head_valid),
      .head_job                 (head_job),
      .head_pop                 (head_pop),
      .head_closing             (head_closing),
      .head_beat                (head_beat),
      .head_tables_busy         (head_tables_busy),
      .pair_valid               (pair_valid),
      .pair_src_data            (pair_src_data),
      .pair_src_resp            (pair_src_resp),
      .pair_dst_data            (pair_dst_data),
      .pair_dst_resp            (pair_dst_resp),
      .pair_pop                 (pair_pop),
      .table_req_valid          (table_req_valid),
      .table_req_second         (table_req_second),
      .table_req_addr           (table_req_addr),
      .table_req_taken          (table_req_taken),
      .buffer_reader_table_valid(buffer_reader_table_valid),
      .buffer_reader_table      (buffer_reader_table),
      .reader_fe_err_valid      (reader_fe_err_valid),
      .reader_fe_err            (reader_fe_err),
      .idle                     (table_idle)
  );

  // PAGES
  logic record_valid;
  logic record_ready;
  page_record_t record;
  logic pages_idle;

  shr_kvq_reader_pages u_pages (
      .clk             (clk),
      .rst_n           (rst_n),
      .head_valid      (head_valid),
      .head_job        (head_job),
      .head_pop        (head_pop),
      .head_closing    (head_closing),
      .head_beat       (head_beat),
      .head_tables_busy(head_tables_busy),
      .head_stopped    (stopped[head_job.job]),
      .pair_valid      (pair_valid),
      .pair_src_data   (pair_src_data),
      .pair_src_resp   (pair_src_resp),
      .pair_dst_data   (pair_dst_data),
      .pair_dst_resp   (pair_dst_resp),
      .pair_pop        (pair_pop),
      .record_valid    (record_valid),
      .record_ready    (record_ready),
      .record          (record),
      .idle            (pages_idle)
  );

  // SLOTS AND PAGE READS
  logic  page_req_valid;
  id_t   page_req_id;
  addr_t page_req_addr;
  logic  page_req_taken;
  logic  issue_idle;

  shr_kvq_reader_issue u_issue (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .record_valid             (record_valid),
      .record_ready             (record_ready),
      .record                   (record),
      .record_stopped           (stopped[record.job]),
      .reader_buffer_alloc_valid(reader_buffer_alloc_valid),
      .reader_buffer_alloc_slot (reader_buffer_alloc_slot),
      .reader_buffer_alloc      (reader_buffer_alloc),
      .quant_reader_free        (quant_reader_free),
      .buffer_reader_marker_free(buffer_reader_marker_free),
      .page_req_valid           (page_req_valid),
      .page_req_id              (page_req_id),
      .page_req_addr            (page_req_addr),
      .page_req_taken           (page_req_taken),
      .idle                     (issue_idle)
  );

  // AR CHANNEL
  shr_kvq_reader_arb u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_req_valid  (desc_pending),
      .desc_req_addr   (desc_addr),
      .desc_req_taken  (desc_taken),
      .table_req_valid (table_req_valid),
      .table_req_second(table_req_second),
      .table_req_addr  (table_req_addr),
      .table_req_taken (table_req_taken),
      .page_req_valid  (page_req_valid),
      .page_req_id     (page_req_id),
      .page_req_addr   (page_req_addr),
      .page_req_taken  (page_req_taken),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready)
  );

  // IDLE
  // The descriptor count is taken after this cycle's returning beat, so that the flag adds no
  // edge to the clock stop after the last descriptor beat of a halt.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_fe_idle <= 1'b1;
    end else begin
      reader_fe_idle <= table_idle && pages_idle && issue_idle && !m_axi_arvalid &&
          !desc_pending && desc_outstanding_next == '0 && !fe_reader_job_valid && !fe_reader_desc_valid;
    end
  end

endmodule
