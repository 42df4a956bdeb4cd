// AXI engine: read slots, reorder buffer, in-order delivery by class and write arbitration.
module shr_axi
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

    // READ REQUESTS
    input  logic    fe_axi_rd_valid,
    output logic    axi_fe_rd_ready,
    input  rd_req_t fe_axi_rd_req,
    input  logic    walker_axi_rd_valid,
    output logic    axi_walker_rd_ready,
    input  rd_req_t walker_axi_rd_req,
    output logic    axi_walker_rd_error_valid,
    output job_t    axi_walker_rd_error_job,

    // DELIVERED STREAM
    output logic    axi_fe_beat_valid,
    input  logic    fe_axi_beat_ready,
    output stream_t axi_fe_beat,
    output logic    axi_walker_beat_valid,
    input  logic    walker_axi_beat_ready,
    output stream_t axi_walker_beat,
    output logic    axi_mul_beat_valid,
    input  logic    mul_axi_beat_ready,
    output stream_t axi_mul_beat,

    // WRITE CLIENTS
    input  logic     output_axi_wr_valid,
    output logic     axi_output_wr_ready,
    input  wr_beat_t output_axi_wr,
    output logic     axi_output_b_valid,
    output resp_t    axi_output_b_resp,
    input  logic     walker_axi_summary_wr_valid,
    output logic     axi_walker_summary_wr_ready,
    input  wr_beat_t walker_axi_summary_wr,
    output logic     axi_walker_summary_b_valid,
    output resp_t    axi_walker_summary_b_resp,
    input  logic     walker_axi_list_wr_valid,
    output logic     axi_walker_list_wr_ready,
    input  wr_beat_t walker_axi_list_wr,
    output logic     axi_walker_list_b_valid,
    output resp_t    axi_walker_list_b_resp,
    input  logic     fe_axi_wr_valid,
    output logic     axi_fe_wr_ready,
    input  wr_beat_t fe_axi_wr,
    output logic     axi_fe_b_valid,
    output resp_t    axi_fe_b_resp,

    // STATE FOR THE FRONT END
    output err_capture_t axi_fe_err,
    output logic         axi_fe_busy,
    output logic         axi_fe_read_beat
);

  localparam int unsigned PTR_W = SLOT_W + 1;

  // READ ISSUE
  logic issue_rob_alloc_valid;
  logic [SLOT_W-1:0] issue_rob_alloc_slot;
  logic [PTR_W-1:0] issue_rob_alloc_pointer;
  logic [LEN_W:0] issue_rob_alloc_beats;
  tag_t [ROB_SLOTS-1:0] issue_rob_tag;
  status_t [ROB_SLOTS-1:0] issue_rob_status;
  len_t [ROB_SLOTS-1:0] issue_rob_len;
  logic [ROB_SLOTS-1:0] issue_rob_marker;
  logic [ROB_SLOTS-1:0] issue_rob_first_bank;
  addr_t [ROB_SLOTS-1:0] issue_rob_addr;
  logic rob_issue_free;
  logic issue_busy_next;

  shr_axi_rd_issue u_rd_issue (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fe_axi_rd_valid        (fe_axi_rd_valid),
      .axi_fe_rd_ready        (axi_fe_rd_ready),
      .fe_axi_rd_req          (fe_axi_rd_req),
      .walker_axi_rd_valid    (walker_axi_rd_valid),
      .axi_walker_rd_ready    (axi_walker_rd_ready),
      .walker_axi_rd_req      (walker_axi_rd_req),
      .m_axi_arid             (m_axi_arid),
      .m_axi_araddr           (m_axi_araddr),
      .m_axi_arlen            (m_axi_arlen),
      .m_axi_arsize           (m_axi_arsize),
      .m_axi_arburst          (m_axi_arburst),
      .m_axi_arcache          (m_axi_arcache),
      .m_axi_arprot           (m_axi_arprot),
      .m_axi_arvalid          (m_axi_arvalid),
      .m_axi_arready          (m_axi_arready),
      .issue_rob_alloc_valid  (issue_rob_alloc_valid),
      .issue_rob_alloc_slot   (issue_rob_alloc_slot),
      .issue_rob_alloc_pointer(issue_rob_alloc_pointer),
      .issue_rob_alloc_beats  (issue_rob_alloc_beats),
      .issue_rob_tag          (issue_rob_tag),
      .issue_rob_status       (issue_rob_status),
      .issue_rob_len          (issue_rob_len),
      .issue_rob_marker       (issue_rob_marker),
      .issue_rob_first_bank   (issue_rob_first_bank),
      .issue_rob_addr         (issue_rob_addr),
      .rob_issue_free         (rob_issue_free),
      .issue_busy_next        (issue_busy_next)
  );

  // REORDER BUFFER
  logic   rob_error_valid;
  resp_t  rob_error_resp;
  job_t   rob_error_job;
  class_e rob_error_class;
  addr_t  rob_error_addr;

  shr_axi_rob u_rob (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .m_axi_rid                (m_axi_rid),
      .m_axi_rdata              (m_axi_rdata),
      .m_axi_rresp              (m_axi_rresp),
      .m_axi_rvalid             (m_axi_rvalid),
      .m_axi_rready             (m_axi_rready),
      .issue_rob_alloc_valid    (issue_rob_alloc_valid),
      .issue_rob_alloc_slot     (issue_rob_alloc_slot),
      .issue_rob_alloc_pointer  (issue_rob_alloc_pointer),
      .issue_rob_alloc_beats    (issue_rob_alloc_beats),
      .issue_rob_tag            (issue_rob_tag),
      .issue_rob_status         (issue_rob_status),
      .issue_rob_len            (issue_rob_len),
      .issue_rob_marker         (issue_rob_marker),
      .issue_rob_first_bank     (issue_rob_first_bank),
      .issue_rob_addr           (issue_rob_addr),
      .rob_issue_free           (rob_issue_free),
      .axi_fe_beat_valid        (axi_fe_beat_valid),
      .fe_axi_beat_ready        (fe_axi_beat_ready),
      .axi_fe_beat              (axi_fe_beat),
      .axi_walker_beat_valid    (axi_walker_beat_valid),
      .walker_axi_beat_ready    (walker_axi_beat_ready),
      .axi_walker_beat          (axi_walker_beat),
      .axi_mul_beat_valid       (axi_mul_beat_valid),
      .mul_axi_beat_ready       (mul_axi_beat_ready),
      .axi_mul_beat             (axi_mul_beat),
      .axi_walker_rd_error_valid(axi_walker_rd_error_valid),
      .axi_walker_rd_error_job  (axi_walker_rd_error_job),
      .rob_error_valid          (rob_error_valid),
      .rob_error_resp           (rob_error_resp),
      .rob_error_job            (rob_error_job),
      .rob_error_class          (rob_error_class),
      .rob_error_addr           (rob_error_addr),
      .axi_fe_read_beat         (axi_fe_read_beat)
  );

  // WRITE PATH
  logic [WCLIENTS-1:0] client_write_valid;
  logic [WCLIENTS-1:0] write_client_ready;
  wr_beat_t [WCLIENTS-1:0] client_write_beat;
  logic [WCLIENTS-1:0] write_client_b_valid;
  resp_t write_client_b_resp;
  logic write_error_valid;
  resp_t write_error_resp;
  wclient_e write_error_client;
  job_t write_error_job;
  addr_t write_error_addr;
  logic write_busy_next;

  assign client_write_valid[WCLIENT_OUTPUT] = output_axi_wr_valid;
  assign client_write_valid[WCLIENT_SUMMARY] = walker_axi_summary_wr_valid;
  assign client_write_valid[WCLIENT_PAGE_LIST] = walker_axi_list_wr_valid;
  assign client_write_valid[WCLIENT_COMPLETION] = fe_axi_wr_valid;
  assign client_write_beat[WCLIENT_OUTPUT] = output_axi_wr;
  assign client_write_beat[WCLIENT_SUMMARY] = walker_axi_summary_wr;
  assign client_write_beat[WCLIENT_PAGE_LIST] = walker_axi_list_wr;
  assign client_write_beat[WCLIENT_COMPLETION] = fe_axi_wr;
  assign axi_output_wr_ready = write_client_ready[WCLIENT_OUTPUT];
  assign axi_walker_summary_wr_ready = write_client_ready[WCLIENT_SUMMARY];
  assign axi_walker_list_wr_ready = write_client_ready[WCLIENT_PAGE_LIST];
  assign axi_fe_wr_ready = write_client_ready[WCLIENT_COMPLETION];
  assign axi_output_b_valid = write_client_b_valid[WCLIENT_OUTPUT];
  assign axi_walker_summary_b_valid = write_client_b_valid[WCLIENT_SUMMARY];
  assign axi_walker_list_b_valid = write_client_b_valid[WCLIENT_PAGE_LIST];
  assign axi_fe_b_valid = write_client_b_valid[WCLIENT_COMPLETION];
  assign axi_output_b_resp = write_client_b_resp;
  assign axi_walker_summary_b_resp = write_client_b_resp;
  assign axi_walker_list_b_resp = write_client_b_resp;
  assign axi_fe_b_resp = write_client_b_resp;

  shr_axi_write u_write (
      .clk                 (clk),
      .rst_n               (rst_n),
      .client_write_valid  (client_write_valid),
      .write_client_ready  (write_client_ready),
      .client_write_beat   (client_write_beat),
      .write_client_b_valid(write_client_b_valid),
      .write_client_b_resp (write_client_b_resp),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awcache       (m_axi_awcache),
      .m_axi_awprot        (m_axi_awprot),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_bresp         (m_axi_bresp),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .write_error_valid   (write_error_valid),
      .write_error_resp    (write_error_resp),
      .write_error_client  (write_error_client),
      .write_error_job     (write_error_job),
      .write_error_addr    (write_error_addr),
      .write_busy_next     (write_busy_next)
  );

  // ERROR EVENTS
  // A read failure wins over a write failure seen in the same cycle, and the
  // write failure is not reported.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_fe_err <= '0;
    end else begin
      axi_fe_err.valid <= rob_error_valid || write_error_valid;
      if (rob_error_valid) begin
        axi_fe_err.write <= 1'b0;
        axi_fe_err.resp <= rob_error_resp;
        axi_fe_err.job <= rob_error_job;
        axi_fe_err.source <= 4'(rob_error_class);
        axi_fe_err.addr <= rob_error_addr;
      end else if (write_error_valid) begin
        axi_fe_err.write <= 1'b1;
        axi_fe_err.resp <= write_error_resp;
        axi_fe_err.job <= write_error_job;
        axi_fe_err.source <= 4'(write_error_client);
        axi_fe_err.addr <= write_error_addr;
      end
    end
  end

  // BUSY
  // Busy stays up for the cycle after each B, which keeps the clock running
  // until a write failure has left the event flop. Otherwise the event could
  // stay asserted under a stopped clock.
  logic b_accept;

  assign b_accept = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) axi_fe_busy <= 1'b0;
    else axi_fe_busy <= issue_busy_next || write_busy_next || b_accept;
  end

  // Writes use one ID and bursts are counted by length, so bid and rlast are not needed.
  logic unused_axi_inputs;
  assign unused_axi_inputs = ^{m_axi_bid, m_axi_rlast};

endmodule
