// Completion record writes: one-beat bursts on AW and W, and the B responses in order.
module shr_topp_frontend_write
  import shr_topp_pkg::*;
  import shr_topp_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI WRITE CHANNELS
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

    // RECORDS
    input  logic        units_awake,
    input  logic        record_issue,
    output logic        record_ready,
    input  record_tag_t record_tag,
    input  data_t       record_data,
    output logic        answer_valid,
    output resp_t       answer_resp,
    output record_tag_t answer_tag,
    output logic        write_beat
);

  localparam logic [2:0] BEAT_SIZE = 3'd6;  // 64 bytes
  localparam logic [1:0] BURST_INCR = 2'd1;
  localparam logic [3:0] CACHE_MODIFIABLE_BUFFERABLE = 4'b0011;

  // Every response is on ID 0 and answers the oldest record.
  /* verilator lint_off UNUSEDSIGNAL */
  id_t unused_bid;
  assign unused_bid = m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  // FIXED FIELDS
  assign m_axi_awid = ID_WRITE;
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE_BUFFERABLE;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wstrb = '1;
  assign m_axi_wlast = 1'b1;

  // ADDRESS AND DATA
  // The W beat goes out only after its AW has been accepted.
  logic aw_take;
  logic w_take;
  logic track_ready;

  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign record_ready = !m_axi_awvalid && !m_axi_wvalid && track_ready;
  assign write_beat = w_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
    end else begin
      if (record_issue) m_axi_awvalid <= 1'b1;
      else if (aw_take) m_axi_awvalid <= 1'b0;

      if (aw_take) m_axi_wvalid <= 1'b1;
      else if (w_take) m_axi_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (record_issue) begin
      m_axi_awaddr <= record_tag.addr;
      m_axi_wdata  <= record_data;
    end
  end

  // RESPONSES
  // bready rises with the first cycle of the unit clocks after reset, as
  // rready does in the stream buffer, and stays high.
  logic track_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_bready <= 1'b0;
    else if (units_awake) m_axi_bready <= 1'b1;
  end

  assign answer_valid = m_axi_bvalid && m_axi_bready;
  assign answer_resp  = m_axi_bresp;

  // The tracker's count is left to the bound checker.
  /* verilator lint_off PINCONNECTEMPTY */
  shr_fifo #(
      .WIDTH($bits(record_tag_t)),
      .DEPTH(RECORDS_OPEN)
  ) u_tracker (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_issue),
      .push_ready(track_ready),
      .push_data (record_tag),
      .pop_valid (track_valid),
      .pop_ready (answer_valid),
      .pop_data  (answer_tag),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A response with nothing tracked breaks the protocol. The tracker ignores
  // its pop, and the bound checker flags it.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_track_valid;
  assign unused_track_valid = track_valid;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
