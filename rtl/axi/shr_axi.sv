// AXI engine: read slots, reorder buffer, in-order delivery by class and write arbitration.
module shr_axi
  import shr_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,

    // AXI4 MANAGER
    output logic [ID_W-1:0]      m_axi_awid,
    output addr_t                m_axi_awaddr,
    output logic [7:0]           m_axi_awlen,
    output logic [2:0]           m_axi_awsize,
    output logic [1:0]           m_axi_awburst,
    output logic [3:0]           m_axi_awcache,
    output logic [2:0]           m_axi_awprot,
    output logic                 m_axi_awvalid,
    input  logic                 m_axi_awready,
    output data_t                m_axi_wdata,
    output logic [STRB_W-1:0]    m_axi_wstrb,
    output logic                 m_axi_wlast,
    output logic                 m_axi_wvalid,
    input  logic                 m_axi_wready,
    input  logic [ID_W-1:0]      m_axi_bid,
    input  resp_t                m_axi_bresp,
    input  logic                 m_axi_bvalid,
    output logic                 m_axi_bready,
    output logic [ID_W-1:0]      m_axi_arid,
    output addr_t                m_axi_araddr,
    output logic [7:0]           m_axi_arlen,
    output logic [2:0]           m_axi_arsize,
    output logic [1:0]           m_axi_arburst,
    output logic [3:0]           m_axi_arcache,
    output logic [2:0]           m_axi_arprot,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    input  logic [ID_W-1:0]      m_axi_rid,
    input  data_t                m_axi_rdata,
    input  resp_t                m_axi_rresp,
    input  logic                 m_axi_rlast,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,

    // READ REQUESTS
    input  logic                 fe_axi_rd_valid,
    output logic                 axi_fe_rd_ready,
    input  rd_req_t              fe_axi_rd_req,
    input  logic                 walker_axi_rd_valid,
    output logic                 axi_walker_rd_ready,
    input  rd_req_t              walker_axi_rd_req,
    output logic                 axi_walker_rd_error_valid,
    output job_t                 axi_walker_rd_error_job,

    // DELIVERED STREAM
    output logic                 axi_fe_beat_valid,
    input  logic                 fe_axi_beat_ready,
    output stream_t              axi_fe_beat,
    output logic                 axi_walker_beat_valid,
    input  logic                 walker_axi_beat_ready,
    output stream_t              axi_walker_beat,
    output logic                 axi_mul_beat_valid,
    input  logic                 mul_axi_beat_ready,
    output stream_t              axi_mul_beat,

    // WRITE CLIENTS
    input  logic                 output_axi_wr_valid,
    output logic                 axi_output_wr_ready,
    input  wr_beat_t             output_axi_wr,
    output logic                 axi_output_b_valid,
    output resp_t                axi_output_b_resp,
    input  logic                 walker_axi_summary_wr_valid,
    output logic                 axi_walker_summary_wr_ready,
    input  wr_beat_t             walker_axi_summary_wr,
    output logic                 axi_walker_summary_b_valid,
    output resp_t                axi_walker_summary_b_resp,
    input  logic                 walker_axi_list_wr_valid,
    output logic                 axi_walker_list_wr_ready,
    input  wr_beat_t             walker_axi_list_wr,
    output logic                 axi_walker_list_b_valid,
    output resp_t                axi_walker_list_b_resp,
    input  logic                 fe_axi_wr_valid,
    output logic                 axi_fe_wr_ready,
    input  wr_beat_t             fe_axi_wr,
    output logic                 axi_fe_b_valid,
    output resp_t                axi_fe_b_resp,

    // STATE FOR THE FRONT END
    output err_capture_t         axi_fe_err,
    input  logic                 fe_axi_err_clear,
    output logic                 axi_fe_busy,
    output logic                 axi_fe_read_beat
);

endmodule
