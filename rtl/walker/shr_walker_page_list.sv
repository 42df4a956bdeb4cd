// Selected-page list: 32 page numbers to a beat, written as one-beat bursts, with B tracking.
module shr_walker_page_list
  import shr_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  start,
    input job_t  job,
    input addr_t base,
    input logic  stop,   // job ended early, the open beat is dropped

    // PAGES
    input  logic  page_valid,
    output logic  page_ready,
    input  page_t page,
    input  logic  page_last,

    // WRITES
    output logic     wr_valid,
    input  logic     wr_ready,
    output wr_beat_t wr,
    input  logic     b_valid,
    input  resp_t    b_resp,

    output logic    idle,
    output logic    failed,
    output status_t fail_status
);

  localparam int unsigned ENTRIES = DATA_W / 16;
  localparam int unsigned ENTRY_BITS = $clog2(ENTRIES);
  localparam int unsigned OUTSTANDING_BITS = 9;

  data_t assembly;
  logic [ENTRY_BITS-1:0] entry;
  logic full;
  addr_t next_addr;
  logic [OUTSTANDING_BITS-1:0] outstanding;
  logic page_take;
  logic move;
  logic wr_take;

  assign page_take = page_valid && page_ready;
  assign page_ready = !full && !stop;
  assign move = full && !stop && (!wr_valid || wr_ready);
  assign wr_take = wr_valid && wr_ready;
  assign idle = !full && !wr_valid && outstanding == '0;

  // ASSEMBLY CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry <= '0;
      full <= 1'b0;
      wr_valid <= 1'b0;
      outstanding <= '0;
      failed <= 1'b0;
      fail_status <= STATUS_OK;
    end else begin
      if (start) begin
        entry <= '0;
        full <= 1'b0;
        failed <= 1'b0;
        fail_status <= STATUS_OK;
      end else if (stop) begin
        full <= 1'b0;
      end else begin
        if (page_take) begin
          entry <= entry + ENTRY_BITS'(1);
          if (page_last || entry == ENTRY_BITS'(ENTRIES - 1)) full <= 1'b1;
        end
        if (move) full <= 1'b0;
      end
      if (move) wr_valid <= 1'b1;
      else if (wr_take) wr_valid <= 1'b0;
      outstanding <= outstanding + OUTSTANDING_BITS'(wr_take) - OUTSTANDING_BITS'(b_valid);
      if (b_valid && b_resp != RESP_OKAY && !failed) begin
        failed <= 1'b1;
        fail_status <= write_status(WCLIENT_PAGE_LIST, b_resp);
      end
    end
  end

  // ASSEMBLY DATA
  // Unused entries of the last beat read 0xFFFF, so a beat starts as all ones.
  always_ff @(posedge clk) begin
    if (start) begin
      assembly  <= '1;
      next_addr <= base;
    end else begin
      if (page_take) assembly[entry*16+:16] <= 16'(page);
      if (move) begin
        assembly <= '1;
        next_addr <= next_addr + addr_t'(BEAT_BYTES);
        wr.addr <= next_addr;
        wr.len <= '0;
        wr.job <= job;
        wr.last <= 1'b1;
        wr.data <= assembly;
      end
    end
  end

endmodule
