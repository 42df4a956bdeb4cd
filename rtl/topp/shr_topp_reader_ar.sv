// AR channel of the sampler: descriptor reads and logits bursts into one output register.
module shr_topp_reader_ar
  import shr_topp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // REQUESTS
    input  logic        desc_req_valid,
    input  addr_t       desc_req_addr,
    output logic        desc_req_taken,
    input  logic        issue_valid,
    input  logic        issue_marker,    // an end marker, which takes no AR
    input  addr_t       issue_addr,
    input  side_entry_t issue_entry,
    output logic        issue_taken,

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

    // SIDE QUEUE
    output logic        reader_buffer_entry_valid,
    output side_entry_t reader_buffer_entry
);

  // Descriptor reads go first. The front end keeps at most four outstanding, so the logits
  // stream loses a few AR cycles per descriptor against eight R cycles per burst.
  logic load;
  logic entry_push;

  assign load = !m_axi_arvalid || m_axi_arready;
  assign desc_req_taken = load && desc_req_valid;
  assign issue_taken = load && issue_valid && !desc_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) m_axi_arvalid <= 1'b0;
    else if (load) m_axi_arvalid <= desc_req_valid || (issue_valid && !issue_marker);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_push <= 1'b0;
    else entry_push <= issue_taken;
  end

  always_ff @(posedge clk) begin
    if (desc_req_taken) begin
      m_axi_arid   <= ID_DESCRIPTOR;
      m_axi_araddr <= desc_req_addr;
      m_axi_arlen  <= 8'd0;
    end else if (issue_taken && !issue_marker) begin
      m_axi_arid   <= ID_LOGITS;
      m_axi_araddr <= issue_addr;
      m_axi_arlen  <= 8'(issue_entry.beats - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_taken) reader_buffer_entry <= issue_entry;
  end

  assign m_axi_arsize = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'd0;

  // SIDE-QUEUE PUSH
  // A burst's entry is pushed in the first cycle its AR is valid, so it reaches the buffer
  // before the handshake and before any R beat of the burst. An end marker sits in the
  // register for one cycle with arvalid low and is pushed then.
  assign reader_buffer_entry_valid = entry_push;

endmodule
