// Page sequencer: frame addresses and failure checks of each page, and the close of every job.
module shr_kvq_reader_pages
  import shr_kvq_pkg::*;
  import shr_kvq_reader_pkg::*;
#(
    parameter int unsigned DEPTH = 4  // page records held for the issue stage
) (
    input logic clk,
    input logic rst_n,

    // HEAD JOB
    // The block-table addresses of the job are the table queue's.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        head_valid,
    input  kvq_job_t    head_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        head_pop,
    output logic        head_closing,
    output table_beat_t head_beat,         // beat of the next page to launch
    input  logic        head_tables_busy,
    input  logic        head_stopped,

    // HEAD BEAT PAIR
    input  logic  pair_valid,
    input  data_t pair_src_data,
    input  resp_t pair_src_resp,
    input  data_t pair_dst_data,
    input  resp_t pair_dst_resp,
    output logic  pair_pop,

    // PAGE RECORDS
    output logic         record_valid,
    input  logic         record_ready,
    output page_record_t record,

    output logic idle
);

  localparam int unsigned FRAME_STAGES = 3;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned FLIGHT_W = $clog2(FRAME_STAGES + 2);

  typedef struct packed {
    page_t page;
    logic  last_page;
    resp_t src_resp;
    resp_t dst_resp;
  } side_t;

  // JOB STATE
  page_t launch_page;
  logic launch_done;
  logic failing;
  status_t fail_status;
  page_t fail_page;
  logic [FLIGHT_W-1:0] in_flight;
  logic [COUNT_W-1:0] record_count;
  logic push_ready;

  logic head_clean;
  logic launch;
  logic launch_last;
  logic close;
  logic record_push;
  page_record_t push_record;

  assign head_clean = head_valid && head_job.status == STATUS_OK;
  assign head_closing = head_valid && (failing || head_stopped);
  assign launch_last = launch_page == head_job.pages - 1'b1;
  assign launch = head_clean && !launch_done && !failing && !head_stopped && pair_valid &&
      COUNT_W'(in_flight) + record_count < COUNT_W'(DEPTH);
  assign pair_pop = launch && (launch_page[3:0] == 4'hF || launch_last);
  assign head_beat = launch_page[PAGES_W-1:4];

  // ENTRY OF THE PAGE
  logic valid_s0;
  logic [31:0] src_frame_s0;
  logic [31:0] dst_frame_s0;
  side_t side_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s0 <= 1'b0;
    else valid_s0 <= launch;
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      src_frame_s0 <= pair_src_data[32*launch_page[3:0]+:32];
      dst_frame_s0 <= pair_dst_data[32*launch_page[3:0]+:32];
      side_s0 <= '{
          page: launch_page,
          last_page: launch_last,
          src_resp: pair_src_resp,
          dst_resp: pair_dst_resp
      };
    end
  end

  // FRAME ADDRESSES
  addr_t src_base_s3;
  logic  src_fault_s3;
  addr_t dst_base_s3;
  logic  dst_fault_s3;
  logic  valid_s3;
  side_t side_s3;
  logic  pipe_busy;

  shr_kvq_reader_frame #(
      .HIGH_SHIFT(13),
      .LOW_SHIFT (9),
      .LAST_BYTE (SRC_LAST_BYTE)
  ) u_src_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s0),
      .in_frame (src_frame_s0),
      .in_pool  (head_job.src_pool),
      .out_base (src_base_s3),
      .out_fault(src_fault_s3)
  );

  shr_kvq_reader_frame #(
      .HIGH_SHIFT(12),
      .LOW_SHIFT (9),
      .LAST_BYTE (DST_LAST_BYTE)
  ) u_dst_frame (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s0),
      .in_frame (dst_frame_s0),
      .in_pool  (head_job.dst_pool),
      .out_base (dst_base_s3),
      .out_fault(dst_fault_s3)
  );

  shr_delay_line #(
      .WIDTH ($bits(side_t)),
      .STAGES(FRAME_STAGES)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s0),
      .in_data  (side_s0),
      .out_valid(valid_s3),
      .out_data (side_s3),
      .busy     (pipe_busy)
  );

  // CHECKS IN THE ORDER OF THE SPECIFICATION
  logic page_fails;
  status_t page_status;

  always_comb begin
    page_fails  = 1'b1;
    page_status = STATUS_OK;
    if (side_s3.src_resp[1]) page_status = read_status(RCLASS_SRC_TABLE, side_s3.src_resp);
    else if (side_s3.dst_resp[1]) page_status = read_status(RCLASS_DST_TABLE, side_s3.dst_resp);
    else if (src_fault_s3 || dst_fault_s3) page_status = STATUS_ADDRESS_FAULT;
    else page_fails = 1'b0;
  end

  // Pages behind a failing one are already in the pipeline and are dropped.
  logic page_out;
  assign page_out = valid_s3 && !failing && !head_stopped;

  // CLOSE
  // A job closes once its pages are out of the pipeline and none of its table beats is
  // held or in flight, so that the end marker follows every read of the job.
  assign close = head_valid && (head_job.status != STATUS_OK || launch_done || failing ||
      head_stopped) && !valid_s0 && !pipe_busy && !head_tables_busy && push_ready;

  always_comb begin
    push_record = '{
        is_end: 1'b0,
        job: head_job.job,
        format: head_job.format,
        page: side_s3.page,
        last_page: side_s3.last_page,
        tokens: side_s3.last_page ? head_job.last_tokens : tokens_t'(TOKENS),
        src_base: src_base_s3,
        dst_base: dst_base_s3,
        status: STATUS_OK
    };
    if (close) begin
      push_record.is_end = 1'b1;
      push_record.last_page = 1'b0;
      push_record.tokens = '0;
      push_record.src_base = '0;
      push_record.dst_base = '0;
      if (head_job.status != STATUS_OK) begin
        push_record.page   = '0;
        push_record.status = head_job.status;
      end else if (failing && !head_stopped) begin
        push_record.page   = fail_page;
        push_record.status = fail_status;
      end else begin
        push_record.page = head_job.pages;
      end
    end
  end

  // The pipeline is empty whenever close is high, so a page record and an end record never meet.
  assign record_push = close || (page_out && !page_fails);
  assign head_pop = close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_page <= '0;
      launch_done <= 1'b0;
      failing <= 1'b0;
      fail_status <= STATUS_OK;
      fail_page <= '0;
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + FLIGHT_W'(launch) - FLIGHT_W'(valid_s3);
      if (launch) begin
        launch_page <= launch_page + 1'b1;
        if (launch_last) launch_done <= 1'b1;
      end
      if (page_out && page_fails) begin
        failing <= 1'b1;
        fail_status <= page_status;
        fail_page <= side_s3.page;
      end
      if (close) begin
        launch_page <= '0;
        launch_done <= 1'b0;
        failing <= 1'b0;
      end
    end
  end

  // RECORD QUEUE
  shr_fifo #(
      .WIDTH($bits(page_record_t)),
      .DEPTH(DEPTH)
  ) u_records (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(record_push),
      .push_ready(push_ready),
      .push_data (push_record),
      .pop_valid (record_valid),
      .pop_ready (record_ready),
      .pop_data  (record),
      .count     (record_count)
  );

  assign idle = !head_valid && !valid_s0 && !pipe_busy && record_count == '0;

endmodule
