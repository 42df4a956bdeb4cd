// Assertions on the top-k selector's handshakes, heap size, bitmap records and scan order.
module shr_topk_checker
  import shr_pkg::*;
  import shr_topk_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                mul_topk_score_valid,
    input logic                topk_mul_score_ready,
    input score_t              mul_topk_score,
    input logic                topk_walker_scan_valid,
    input logic                walker_topk_scan_ready,
    input scan_t               topk_walker_scan,
    input node_t               count,
    input logic   [TOPK_W-1:0] topk,
    input logic                op_enter,
    input logic                record_busy,
    input logic                record_done,
    input logic                heap_ram_conflict,
    input logic                score_in,
    input logic                opening,
    input logic                do_replace,
    input entry_t              item,
    input entry_t              root,
    input logic                heap_busy,
    input entry_t              level0_entries        [ 1],
    input entry_t              level1_entries        [ 2],
    input entry_t              level2_entries        [ 4],
    input entry_t              level3_entries        [ 8],
    input entry_t              level4_entries        [16],
    input entry_t              level5_entries        [32],
    input entry_t              level6_entries        [64]
);

  // Properties start one edge after reset, so that $past and |=> never reach
  // back into reset or across the stopped clock before it.
  logic warm;
  logic armed;
  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      warm  <= 1'b0;
      armed <= 1'b0;
    end else begin
      warm  <= 1'b1;
      armed <= warm;
    end

  // SCORE INPUT
  score_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      mul_topk_score_valid && !topk_mul_score_ready |=>
          mul_topk_score_valid && $stable(
      mul_topk_score
  ))
  else $error("score changed or dropped before it was taken");

  op_only_on_handshake :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      op_enter |-> mul_topk_score_valid && topk_mul_score_ready && !mul_topk_score.end_marker)
  else $error("heap operation entered without an accepted score");

  op_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) op_enter |=> !op_enter [* (OP_SPACING - 1)])
  else $error("heap operations closer than %0d cycles", OP_SPACING);

  ready_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !topk_mul_score_ready)
  else $error("score ready high in reset");

  // HEAP AND BITMAP
  heap_size :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) count <= node_t'(topk))
  else $error("heap holds %0d entries with k = %0d", count, topk);

  record_not_overrun :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) op_enter |-> !record_busy || record_done)
  else $error("bitmap record overwritten before it finished");

  level7_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !heap_ram_conflict)
  else $error("two accesses to the level-7 RAM in one cycle");

  // HEAP ORDER AND KEPT SET
  // With no operation in flight, no entry of the flop levels (positions 1 to 127) ranks below its
  // parent, so the root is the weakest entry kept there. The root also ranks above every score of
  // the job that was dropped or evicted, so the kept set is exactly the k highest.
  localparam int unsigned FLOP_POSITIONS = 127;

  entry_t flop_heap[1:FLOP_POSITIONS];
  logic heap_ordered;
  logic dropped_valid;
  entry_t dropped_best;

  always_comb begin
    flop_heap[1] = level0_entries[0];
    for (int node = 0; node < 2; node++) flop_heap[2+node] = level1_entries[node];
    for (int node = 0; node < 4; node++) flop_heap[4+node] = level2_entries[node];
    for (int node = 0; node < 8; node++) flop_heap[8+node] = level3_entries[node];
    for (int node = 0; node < 16; node++) flop_heap[16+node] = level4_entries[node];
    for (int node = 0; node < 32; node++) flop_heap[32+node] = level5_entries[node];
    for (int node = 0; node < 64; node++) flop_heap[64+node] = level6_entries[node];
    heap_ordered = 1'b1;
    for (int position = 2; position <= FLOP_POSITIONS; position++) begin
      if (node_t'(position) <= count && entry_below(
              flop_heap[position], flop_heap[position/2]
          )) begin
        heap_ordered = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_valid <= 1'b0;
    end else if (score_in && opening) begin
      dropped_valid <= 1'b0;
    end else if (score_in && !op_enter) begin
      dropped_valid <= 1'b1;
      if (!dropped_valid || entry_below(dropped_best, item)) dropped_best <= item;
    end else if (op_enter && do_replace) begin
      dropped_valid <= 1'b1;
      if (!dropped_valid || entry_below(dropped_best, root)) dropped_best <= root;
    end
  end

  heap_order :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !heap_busy |-> heap_ordered)
  else $error("heap entry ranks below its parent with %0d entries", count);

  root_above_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      !heap_busy && dropped_valid && count != '0 |-> entry_below(
      dropped_best, root
  ))
  else $error("a dropped or evicted score ranks above the root");

  // SCAN OUTPUT
  scan_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      topk_walker_scan_valid && !walker_topk_scan_ready |=>
          topk_walker_scan_valid && $stable(
      topk_walker_scan
  ))
  else $error("scan item changed or dropped before it was taken");

  scan_valid_low_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !topk_walker_scan_valid)
  else $error("scan valid high in reset");

  none_is_last :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      topk_walker_scan_valid && topk_walker_scan.none |-> topk_walker_scan.last)
  else $error("scan item with none but not last");

  // Pages of one job leave in strictly ascending order.
  logic  previous_valid;
  page_t previous_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      previous_valid <= 1'b0;
      previous_page  <= '0;
    end else if (topk_walker_scan_valid && walker_topk_scan_ready) begin
      previous_valid <= !topk_walker_scan.last;
      previous_page  <= topk_walker_scan.page;
    end
  end

  scan_ascending :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      topk_walker_scan_valid && previous_valid |-> topk_walker_scan.page > previous_page &&
          !topk_walker_scan.none)
  else $error("scan page %0d after page %0d", topk_walker_scan.page, previous_page);

endmodule

bind shr_topk shr_topk_checker u_shr_topk_checker (
    .*,
    .level0_entries(u_heap.g_level[0].u_level.entries),
    .level1_entries(u_heap.g_level[1].u_level.entries),
    .level2_entries(u_heap.g_level[2].u_level.entries),
    .level3_entries(u_heap.g_level[3].u_level.entries),
    .level4_entries(u_heap.g_level[4].u_level.entries),
    .level5_entries(u_heap.g_level[5].u_level.entries),
    .level6_entries(u_heap.u_tail.u_level6.entries)
);
