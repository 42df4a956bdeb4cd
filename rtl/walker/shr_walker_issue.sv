// Read scheduler and request register: at most one read a cycle, chosen by the job's state.
module shr_walker_issue
  import shr_pkg::*;
#(
    localparam int unsigned FRAME_HI_BITS = ADDR_W - 9,  // frame addresses in 512-byte units
    localparam int unsigned BT_GROUP_BITS = PAGE_W - 6,
    localparam int unsigned BT_BEAT_BITS  = PAGE_W - 4
) (
    input logic clk,
    input logic rst_n,

    // JOB
    input job_t          job,
    input logic          stop,
    input status_t       status,
    input logic          is_append,
    input addr_t         query_base,
    input addr_t         block_table,
    input page_t         append_page,
    input logic    [3:0] append_slot,

    // STATE
    input logic query_turn,
    input logic pass1_turn,
    input logic pass2_turn,
    input logic append_line_turn,
    input logic append_key_turn,
    input logic append_summary_turn,
    input logic end_turn,

    // QUERY AND PASS 1
    input logic  [              2:0] query_head,
    input logic                      group_ok,
    input logic  [  BT_GROUP_BITS:0] group,
    input logic  [ BT_BEAT_BITS-1:0] group_beats_left,
    input logic                      summary_ready,
    input logic  [FRAME_HI_BITS-1:0] summary_frame_hi,
    input page_t                     summary_page,
    input logic                      summary_last,

    // PASS 2
    input logic                      line_ready,
    input page_t                     line_page,
    input logic                      value_turn,
    input logic                      key_ok,
    input logic  [              2:0] part,
    input logic  [FRAME_HI_BITS-1:0] key_frame_hi,
    input page_t                     key_page,
    input logic  [              4:0] key_tokens,
    input logic  [FRAME_HI_BITS-1:0] value_frame_hi,
    input page_t                     value_page,
    input logic  [              4:0] value_tokens,
    input logic                      value_last,

    // APPEND
    input logic [FRAME_HI_BITS-1:0] append_frame_hi,
    input logic                     append_hazard,

    // ISSUE STROBES
    output logic issue_free,
    output logic query_issue,
    output logic p1_bt_issue,
    output logic p1_sum_issue,
    output logic kv_issue,
    output logic app_bt_issue,
    output logic app_key_issue,
    output logic app_sum_issue,
    output logic end_issue,

    // READ REQUESTS
    output logic    rd_valid,
    input  logic    rd_ready,
    output rd_req_t rd_req
);

  localparam int unsigned V_UNITS = V_OFFSET / 512;
  localparam int unsigned SUMMARY_UNITS = SUMMARY_OFFSET / 512;
  localparam int unsigned QUERY_BEATS = ROW_BYTES / BEAT_BYTES;

  function automatic rd_req_t make_req(
      input addr_t addr, input len_t len, input class_e cls, input job_t job_tag, input page_t page,
      input logic [2:0] tag_part, input logic [4:0] tokens, input logic last);
    rd_req_t req;
    req.addr = addr;
    req.len = len;
    req.tag.job = job_tag;
    req.tag.cls = cls;
    req.tag.page = page;
    req.tag.part = tag_part;
    req.tag.tokens = tokens;
    req.tag.last = last;
    req.status = STATUS_OK;
    return req;
  endfunction

  logic issue_load;
  rd_req_t issue_req;
  logic p2_bt_issue;
  addr_t query_addr;
  addr_t group_addr;
  addr_t summary_addr;
  addr_t line_addr;
  addr_t value_addr;
  addr_t key_addr;
  addr_t append_line_addr;
  addr_t append_key_addr;
  addr_t append_summary_addr;

  // CANDIDATE ADDRESSES
  // Every candidate has its own adder, and the state only steers the final select. Keep them
  // apart: one shared adder behind a state-driven operand select puts the state decode ahead of
  // the 40-bit carry chain and leaves the request register with almost no slack.
  assign query_addr = query_base + addr_t'({query_head, 8'd0});
  assign group_addr = block_table + addr_t'({group, 8'd0});
  assign summary_addr = {summary_frame_hi + FRAME_HI_BITS'(SUMMARY_UNITS), 9'd0};
  assign line_addr = block_table + addr_t'({line_page[PAGE_W-1:4], 6'd0});
  assign value_addr = {value_frame_hi + FRAME_HI_BITS'(V_UNITS) + FRAME_HI_BITS'(part), 9'd0};
  assign key_addr = {key_frame_hi + FRAME_HI_BITS'(part), 9'd0};
  assign append_line_addr = block_table + addr_t'({append_page[PAGE_W-1:4], 6'd0});
  assign append_key_addr = {append_frame_hi, 9'd0} + addr_t'({append_slot, 8'd0});
  assign append_summary_addr = {append_frame_hi + FRAME_HI_BITS'(SUMMARY_UNITS), 9'd0};

  // ISSUE SELECT
  assign issue_free = !rd_valid || rd_ready;

  always_comb begin
    issue_req = make_req('0, '0, CLASS_DESC, job, '0, '0, '0, 1'b0);
    query_issue = 1'b0;
    p1_bt_issue = 1'b0;
    p1_sum_issue = 1'b0;
    p2_bt_issue = 1'b0;
    kv_issue = 1'b0;
    app_bt_issue = 1'b0;
    app_key_issue = 1'b0;
    app_sum_issue = 1'b0;
    end_issue = 1'b0;
    if (issue_free && !stop) begin
      if (query_turn) begin
        query_issue = 1'b1;
        issue_req = make_req(
          query_addr,
          len_t'(QUERY_BEATS - 1),
          CLASS_QUERY,
          job,
          page_t'(query_head),
          query_head,
          5'd0,
          1'b0
        );
      end else if (pass1_turn && group_ok) begin
        p1_bt_issue = 1'b1;
        issue_req = make_req(
          group_addr,
          group_beats_left >= BT_BEAT_BITS'(3) ? 3'd3 : group_beats_left[2:0],
          CLASS_BT_PASS1,
          job,
          {
            group[BT_GROUP_BITS-1:0], 6'd0
          },
          group[2:0],
          5'd0,
          1'b0
        );
      end else if (pass1_turn && summary_ready) begin
        p1_sum_issue = 1'b1;
        issue_req = make_req(
          summary_addr,
          len_t'(SUMMARY_BEATS - 1),
          CLASS_SUMMARY,
          job,
          summary_page,
          3'd0,
          5'(TOKENS),
          summary_last
        );
      end else if (pass2_turn && line_ready) begin
        p2_bt_issue = 1'b1;
        issue_req =
            make_req(line_addr, len_t'(0), CLASS_BT_PASS2, job, line_page, 3'd0, 5'd0, 1'b0);
      end else if (pass2_turn && value_turn) begin
        kv_issue = 1'b1;
        issue_req = make_req(
          value_addr,
          len_t'(BURST_MAX - 1),
          CLASS_VALUE,
          job,
          value_page,
          part,
          value_tokens,
          value_last && part == 3'd7
        );
      end else if (pass2_turn && key_ok) begin
        kv_issue = 1'b1;
        issue_req = make_req(key_addr, len_t'(BURST_MAX - 1), CLASS_KEY, job, key_page, part,
                             key_tokens, 1'b0);
      end else if (append_line_turn) begin
        app_bt_issue = 1'b1;
        issue_req = make_req(append_line_addr, len_t'(0), CLASS_BT_APPEND, job, append_page, 3'd0,
                             5'd0, 1'b0);
      end else if (append_key_turn) begin
        app_key_issue = 1'b1;
        issue_req = make_req(
          append_key_addr,
          len_t'(QUERY_BEATS - 1),
          CLASS_APPEND_KEY,
          job,
          append_page,
          3'd0,
          5'd0,
          1'b0
        );
      end else if (append_summary_turn && !append_hazard) begin
        app_sum_issue = 1'b1;
        issue_req = make_req(
          append_summary_addr,
          len_t'(SUMMARY_BEATS - 1),
          CLASS_APPEND_SUMMARY,
          job,
          append_page,
          3'd0,
          5'd0,
          1'b0
        );
      end
    end
    if (issue_free && end_turn) begin
      end_issue = 1'b1;
      issue_req =
          make_req('0, '0, is_append ? CLASS_END_APPEND : CLASS_END_ATTEND, job, '0, '0, '0, 1'b0);
      issue_req.status = status;
    end
    issue_load = query_issue || p1_bt_issue || p1_sum_issue || p2_bt_issue || kv_issue ||
        app_bt_issue || app_key_issue || app_sum_issue || end_issue;
  end

  // REQUEST REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else if (issue_load) begin
      rd_valid <= 1'b1;
    end else if (rd_ready) begin
      rd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_load) rd_req <= issue_req;
  end

endmodule
