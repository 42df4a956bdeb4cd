// Pass-1 block table: group reads, the eight-beat buffer and the page fetch into the frame pipeline.
module shr_walker_pass1
  import shr_pkg::*;
#(
    localparam int unsigned BT_GROUP_BITS = PAGE_W - 6,
    localparam int unsigned BT_BEAT_BITS  = PAGE_W - 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     start,
    input logic                     active,
    input page_t                    last_scored,
    input logic  [BT_BEAT_BITS-1:0] last_beat,

    // GROUP READS
    output logic                    group_ok,
    output logic [ BT_GROUP_BITS:0] group,
    output logic [BT_BEAT_BITS-1:0] group_beats_left,
    input  logic                    group_issue,

    // BLOCK-TABLE BEATS
    input logic        beat_valid,
    input logic  [2:0] beat_index,
    input data_t       beat_data,

    // PAGE FETCH
    output logic         fetch_valid,
    input  logic         fetch_ready,
    output logic  [31:0] fetch_frame,
    output page_t        fetch_page
);

  localparam int unsigned BT_BEATS = 8;  // two groups of four beats
  localparam int unsigned ENTRY_BITS = 32;

  logic [BT_BEATS-1:0][DATA_W-1:0] buffer;
  logic [BT_BEATS-1:0] beat_full_q;
  logic group_done_q;
  logic fetch_done_q;

  // Group g + 1 waits until every page of group g - 1 has left, so one group is always ahead.
  assign group_ok = !group_done_q &&
      group <= {1'b0, fetch_page[PAGE_W-1:6]} + (BT_GROUP_BITS + 1)'(1);
  assign group_beats_left = last_beat - {group[BT_GROUP_BITS-1:0], 2'b00};

  assign fetch_valid = active && !fetch_done_q && beat_full_q[fetch_page[6:4]] && fetch_ready;
  assign fetch_frame = buffer[fetch_page[6:4]][fetch_page[3:0]*ENTRY_BITS+:ENTRY_BITS];

  // COUNTERS AND BEAT FLAGS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group <= '0;
      group_done_q <= 1'b0;
      fetch_page <= '0;
      fetch_done_q <= 1'b0;
      beat_full_q <= '0;
    end else if (start) begin
      group <= '0;
      group_done_q <= 1'b0;
      fetch_page <= page_t'(1);
      fetch_done_q <= 1'b0;
      beat_full_q <= '0;
    end else begin
      if (group_issue) begin
        group <= group + (BT_GROUP_BITS + 1)'(1);
        if (group[BT_GROUP_BITS-1:0] == last_beat[BT_BEAT_BITS-1:2]) group_done_q <= 1'b1;
      end
      if (fetch_valid) begin
        fetch_page <= fetch_page + page_t'(1);
        if (fetch_page == last_scored) fetch_done_q <= 1'b1;
        if (fetch_page[3:0] == 4'd15) beat_full_q[fetch_page[6:4]] <= 1'b0;
      end
      if (beat_valid) beat_full_q[beat_index] <= 1'b1;
    end
  end

  // BUFFER
  always_ff @(posedge clk) begin
    if (beat_valid) buffer[beat_index] <= beat_data;
  end

endmodule
