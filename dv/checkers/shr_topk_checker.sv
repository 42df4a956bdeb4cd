// Assertions on the top-k selector's handshakes, heap contents, bitmap records and scan order.
module shr_topk_checker
  import shr_pkg::*;
  import shr_topk_pkg::*;
#(
    parameter  int unsigned HEAP_SIZE  = HEAP_SIZE_MAX,
    localparam int unsigned LEAF_LEVEL = $clog2(HEAP_SIZE),
    localparam int unsigned RAM_ADDR_W = LEAF_LEVEL - 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    mul_topk_score_valid,
    input logic                    topk_mul_score_ready,
    input score_t                  mul_topk_score,
    input logic                    topk_walker_scan_valid,
    input logic                    walker_topk_scan_ready,
    input scan_t                   topk_walker_scan,
    input node_t                   count,
    input logic   [    TOPK_W-1:0] topk,
    input logic                    op_enter,
    input logic                    record_busy,
    input logic                    record_done,
    input logic                    heap_ram_conflict,
    input logic                    score_in,
    input logic                    opening,
    input logic                    do_replace,
    input entry_t                  item,
    input entry_t                  root,
    input logic                    heap_busy,
    input logic                    ram_write,
    input logic   [RAM_ADDR_W-1:0] ram_address,
    input entry_t                  ram_write_entry,
    input logic                    ram_read,
    input entry_t                  ram_read_entry,
    input entry_t                  leaf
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

  ram_level_port :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !heap_ram_conflict)
  else $error("two accesses to the RAM level in one cycle");

  topk_within_heap :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) topk <= TOPK_W'(HEAP_SIZE))
  else $error("k = %0d on a heap of %0d entries", topk, HEAP_SIZE);

  // RAM LEVEL SHADOW
  // The RAM level is copied from its write port, so the check does not depend on the RAM
  // model behind the wrapper. A word counts once it has been written since reset.
  localparam int unsigned RAM_WORDS = HEAP_SIZE / 2;

  entry_t                  ram_shadow         [RAM_WORDS];
  logic   [ RAM_WORDS-1:0] ram_shadow_written;
  logic                    ram_read_q;
  logic   [RAM_ADDR_W-1:0] ram_read_address_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_shadow_written <= '0;
      ram_read_q <= 1'b0;
    end else begin
      if (ram_write) ram_shadow_written[ram_address] <= 1'b1;
      ram_read_q <= ram_read && !ram_write;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_write) ram_shadow[ram_address] <= ram_write_entry;
    if (ram_read) ram_read_address_q <= ram_address;
  end

  ram_read_matches_shadow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      ram_read_q && ram_shadow_written[ram_read_address_q] |->
          ram_read_entry == ram_shadow[ram_read_address_q])
  else $error("RAM level word %0d read back differs from its last write", ram_read_address_q);

  // HEAP IMAGE
  // Positions 1 to HEAP_SIZE: the flop levels as stored, the RAM level from the shadow and the
  // leaf. The flop levels are reached by name from the selector, where the checker is bound.
  entry_t [HEAP_SIZE:1] heap;

  for (genvar level = 0; level < LEAF_LEVEL - 2; level++) begin : g_front_level
    for (genvar node = 0; node < 2 ** level; node++) begin : g_node
      assign heap[2**level+node] = u_heap.g_level[level].u_level.entries[node];
    end
  end

  for (genvar node = 0; node < HEAP_SIZE / 4; node++) begin : g_flop_level
    assign heap[HEAP_SIZE/4+node] = u_heap.u_tail.u_level.entries[node];
  end

  for (genvar node = 0; node < RAM_WORDS; node++) begin : g_ram_level
    assign heap[RAM_WORDS+node] = ram_shadow[node];
  end

  assign heap[HEAP_SIZE] = leaf;

  // HEAP ORDER AND KEPT SET
  // With no operation in flight, no kept entry ranks below its parent, so the root is the weakest
  // entry kept. The root also ranks above every score of the job that was dropped or evicted.
  logic   heap_ordered;
  logic   dropped_valid;
  entry_t dropped_best;

  always_comb begin
    heap_ordered = 1'b1;
    for (int position = 2; position <= HEAP_SIZE; position++) begin
      if (node_t'(position) <= count && entry_below(heap[position], heap[position/2])) begin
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

  // The model holds the entries that entered the heap this job less the evicted roots. Once the
  // heap settles after an operation, positions 1 to count must hold exactly these entries, each
  // once. The check waits for a settled heap because an operation in flight holds one entry in
  // its pipeline. The selector clears its count when it goes idle, so no check runs there.
  logic [MAX_PAGES-1:0] model_kept;
  rank_t model_rank[MAX_PAGES];
  node_t model_count;
  logic check_due;
  logic heap_matches_model;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_kept  <= '0;
      model_count <= '0;
      check_due   <= 1'b0;
    end else begin
      if (op_enter) begin
        if (opening) begin
          model_kept <= '0;
          model_kept[item.page] <= 1'b1;
          model_count <= node_t'(1);
        end else begin
          model_kept[item.page] <= 1'b1;
          if (do_replace) model_kept[root.page] <= 1'b0;
          else model_count <= model_count + node_t'(1);
        end
      end
      if (op_enter) check_due <= 1'b1;
      else if (!heap_busy) check_due <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (op_enter) model_rank[item.page] <= item.rank;
  end

  always_comb begin
    heap_matches_model = 1'b1;
    if (check_due && !heap_busy && !opening) begin
      bit seen[page_t];
      seen.delete();
      if (count != model_count) heap_matches_model = 1'b0;
      for (int position = 1; position <= HEAP_SIZE; position++) begin
        if (node_t'(position) <= count) begin
          if (!model_kept[heap[position].page] || seen.exists(
                  heap[position].page
              ) || model_rank[heap[position].page] != heap[position].rank) begin
            heap_matches_model = 1'b0;
          end
          seen[heap[position].page] = 1'b1;
        end
      end
    end
  end

  heap_kept_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      check_due && !heap_busy && !opening |-> heap_matches_model)
  else $error("heap of %0d entries lost, duplicated or changed an entry", count);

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

  // ABORT ITEMS
  // An end marker that meets no open job, or a job still short of its last score, is answered
  // by exactly one item with none and last, whatever the job's parameters say. The output flop
  // is empty whenever such a marker is taken, so the item is offered two cycles later.
  logic marker_in;
  logic scoring;  // a job has scores but not its last one
  logic abort_owed;
  job_t abort_job;

  assign marker_in = mul_topk_score_valid && topk_mul_score_ready && mul_topk_score.end_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scoring <= 1'b0;
      abort_owed <= 1'b0;
      abort_job <= '0;
    end else begin
      if (score_in) scoring <= !mul_topk_score.last;
      else if (marker_in) scoring <= 1'b0;
      if (marker_in && (opening || scoring)) begin
        abort_owed <= 1'b1;
        abort_job  <= mul_topk_score.job;
      end else if (topk_walker_scan_valid && walker_topk_scan_ready && topk_walker_scan.none) begin
        abort_owed <= 1'b0;
      end
    end
  end

  abort_item_answers_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      marker_in && (opening || scoring) |=> ##1 topk_walker_scan_valid &&
          topk_walker_scan.none && topk_walker_scan.last && topk_walker_scan.job == abort_job)
  else $error("end marker of job %0d not answered by an item with none and last", abort_job);

  abort_item_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      topk_walker_scan_valid && topk_walker_scan.none |-> abort_owed)
  else $error("item with none that answers no end marker");

  one_abort_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) marker_in |-> !abort_owed)
  else $error("end marker taken while an abort item is still owed");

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

bind shr_topk shr_topk_checker #(
    .HEAP_SIZE(HEAP_SIZE)
) u_shr_topk_checker (
    .*,
    .ram_write      (u_heap.u_tail.ram_write),
    .ram_address    (u_heap.u_tail.ram_address),
    .ram_write_entry(u_heap.u_tail.ram_write_entry),
    .ram_read       (u_heap.u_tail.ram_read0 || u_heap.u_tail.ram_read1),
    .ram_read_entry (u_heap.u_tail.ram_read_entry),
    .leaf           (u_heap.u_tail.leaf)
);
