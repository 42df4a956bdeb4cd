// Error events of the sampler's front end, in priority order into the first-failure capture.
module shr_topp_frontend_errors
  import shr_topp_pkg::*;
  import shr_topp_frontend_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DESCRIPTOR READS
    input logic        desc_error,  // a descriptor beat answered with an error
    input resp_t       desc_resp,
    input ring_index_t desc_index,
    input ring_base_t  desc_base,

    // LOGITS READS
    input logic       logits_error_valid,
    input err_event_t logits_error,
    input addr_t      logits_row,          // row of the failing job

    // COMPLETION WRITES
    input logic  comp_error,
    input resp_t comp_resp,
    input job_t  comp_job,
    input addr_t comp_addr,   // slot of the failing record

    // CAPTURE REGISTER
    input  logic      clear,
    output logic      capture_valid,
    output err_info_t capture_info
);

  localparam int unsigned ENTRY_LSB = $clog2(BEAT_BYTES);  // ring entries and row beats
  localparam int unsigned ENTRY_INDEX_W = ADDR_W - ENTRY_LSB;

  typedef logic [ENTRY_INDEX_W-1:0] entry_index_t;

  function automatic addr_t entry_address(input addr_t base, input entry_index_t index);
    return base + {index, ENTRY_LSB'(0)};
  endfunction

  // READ ERRORS
  // Registered first, with their addresses formed a cycle later.
  logic desc_valid_q;
  resp_t desc_resp_q;
  ring_index_t desc_index_q;
  logic logits_valid_q;
  err_event_t logits_q;
  addr_t logits_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_valid_q   <= 1'b0;
      logits_valid_q <= 1'b0;
    end else begin
      desc_valid_q   <= desc_error;
      logits_valid_q <= logits_error_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (desc_error) begin
      desc_resp_q  <= desc_resp;
      desc_index_q <= desc_index;
    end
    if (logits_error_valid) begin
      logits_q <= logits_error;
      logits_row_q <= logits_row;
    end
  end

  // SELECTION
  // The descriptor read wins, then the logits read and the completion write.
  err_info_t desc_info;
  err_info_t logits_info;
  err_info_t comp_info;
  logic event_valid;
  err_info_t event_info;

  always_comb begin
    desc_info = '{
        write: 1'b0,
        resp: desc_resp_q,
        job: '0,
        source: SOURCE_DESCRIPTOR,
        addr: entry_address({desc_base, RING_BASE_LSB'(0)}, entry_index_t'(desc_index_q))
    };
    logits_info = '{
        write: 1'b0,
        resp: logits_q.resp,
        job: logits_q.job,
        source: SOURCE_LOGITS,
        addr: entry_address(logits_row_q, entry_index_t'(logits_q.beat))
    };
    comp_info = '{
        write: 1'b1,
        resp: comp_resp,
        job: comp_job,
        source: SOURCE_COMPLETION,
        addr: comp_addr
    };

    event_valid = 1'b1;
    if (desc_valid_q) event_info = desc_info;
    else if (logits_valid_q) event_info = logits_info;
    else begin
      event_valid = comp_error;
      event_info  = comp_info;
    end
  end

  // CAPTURE
  shr_err_capture #(
      .WIDTH($bits(err_info_t))
  ) u_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .event_valid  (event_valid),
      .event_info   (event_info),
      .clear        (clear),
      .capture_valid(capture_valid),
      .capture_info (capture_info)
  );

endmodule
