// AR channel: descriptor, block-table and page reads into one output register.
module shr_kvq_reader_arb
  import shr_kvq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUESTS
    input  logic  desc_req_valid,
    input  addr_t desc_req_addr,
    output logic  desc_req_taken,
    input  logic  table_req_valid,
    input  logic  table_req_second,  // destination read of a block-table pair
    input  addr_t table_req_addr,
    output logic  table_req_taken,
    input  logic  page_req_valid,
    input  id_t   page_req_id,
    input  addr_t page_req_addr,
    output logic  page_req_taken,

    // AR CHANNEL
    output id_t         m_axi_arid,
    output addr_t       m_axi_araddr,
    output logic  [7:0] m_axi_arlen,
    output logic  [2:0] m_axi_arsize,
    output logic  [1:0] m_axi_arburst,
    output logic  [3:0] m_axi_arcache,
    output logic  [2:0] m_axi_arprot,
    output logic        m_axi_arvalid,
    input  logic        m_axi_arready
);

  // Descriptor and block-table reads are rare and go first; page reads never wait long on them.
  // The second read of a block-table pair goes ahead of everything, so the two reads of a
  // pair take consecutive AR handshakes.
  logic load;
  logic pair_second;

  assign load = !m_axi_arvalid || m_axi_arready;
  assign pair_second = table_req_valid && table_req_second;
  assign desc_req_taken = load && desc_req_valid && !pair_second;
  assign table_req_taken = load && table_req_valid && (pair_second || !desc_req_valid);
  assign page_req_taken = load && page_req_valid && !desc_req_valid && !table_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (load) begin
      m_axi_arvalid <= desc_req_valid || table_req_valid || page_req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (table_req_taken) begin
      m_axi_arid   <= ID_TABLE;
      m_axi_araddr <= table_req_addr;
      m_axi_arlen  <= 8'd0;
    end else if (desc_req_taken) begin
      m_axi_arid   <= ID_DESCRIPTOR;
      m_axi_araddr <= desc_req_addr;
      m_axi_arlen  <= 8'd0;
    end else if (page_req_taken) begin
      m_axi_arid   <= page_req_id;
      m_axi_araddr <= page_req_addr;
      m_axi_arlen  <= 8'(BURST_BEATS - 1);
    end
  end

  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'd0;

endmodule
