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
    input logic                heap_ram_conflict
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

bind shr_topk shr_topk_checker u_shr_topk_checker (.*);
